// Ambert-QEC instance

module amb_qec
  import amb_pkg::*;
#(
    parameter int unsigned DECODER_LANES = LANES
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_pclk,
    input  logic                  i_presetn,
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [APB_STRB_W-1:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pready,
    output logic                  o_pslverr,
    input  logic                  i_s_tvalid,
    output logic                  o_s_tready,
    input  logic [    WORD_W-1:0] i_s_tdata,
    input  logic                  i_s_tlast,
    input  logic                  i_tinj_req,
    output logic                  o_tinj_grant,
    output logic [THROTTLE_W-1:0] o_throttle_level,
    output logic                  o_stall,
    output logic [           2:0] o_stall_reason,
    output logic                  o_patch_lost,
    input  logic                  i_ff_req_valid,
    output logic                  o_ff_req_ready,
    input  logic [   ROUND_W-1:0] i_ff_req_round,
    input  logic                  i_ff_req_basis,
    input  logic                  i_ff_req_raw,
    input  logic [  FF_TAG_W-1:0] i_ff_req_tag,
    output logic                  o_ff_rsp_valid,
    input  logic                  i_ff_rsp_ready,
    output logic [  FF_TAG_W-1:0] o_ff_rsp_tag,
    output logic                  o_ff_rsp_outcome,
    output logic [           1:0] o_ff_rsp_status,
    output logic                  o_trace_x_valid,
    output logic [           1:0] o_trace_x_kind,
    output logic [   ROUND_W-1:0] o_trace_x_round,
    output logic [    DATA_W-1:0] o_trace_x_index,
    output logic [     GEN_W-1:0] o_trace_x_gen,
    output logic [           1:0] o_trace_x_marks,
    output logic                  o_trace_z_valid,
    output logic [           1:0] o_trace_z_kind,
    output logic [   ROUND_W-1:0] o_trace_z_round,
    output logic [    DATA_W-1:0] o_trace_z_index,
    output logic [     GEN_W-1:0] o_trace_z_gen,
    output logic [           1:0] o_trace_z_marks,
    output logic                  o_irq
);

  localparam int unsigned INIT_UNITS = 4;
  localparam int unsigned CROSS_ADDR_LSB = 2;

  // Instance state
  logic                                                       enable;
  logic                                                       run;
  logic                                                       start;
  logic                                                       initializing;
  logic                                                       patch_lost;
  logic           [             INIT_UNITS-1:0]               init_done;

  // Configuration
  logic           [                 DIST_W-1:0]               distance;
  basis_e                                                     init_basis;
  logic           [                CYCLE_W-1:0]               round_period;
  logic           [                CYCLE_W-1:0]               round_timeout;
  logic           [                ROUND_W-1:0]               start_timeout;
  logic           [                        7:0]               link_limit;
  logic           [                CYCLE_W-1:0]               window_budget;
  logic           [                 NODE_W-1:0]               cluster_cap;
  logic           [                DEPTH_W-1:0]               hot_threshold;
  logic           [                DEPTH_W-1:0]               stall_depth_rise;
  logic           [                DEPTH_W-1:0]               stall_depth_release;
  logic           [                CYCLE_W-1:0]               stall_time;
  logic           [        THROTTLE_LEVELS-1:0][ DEPTH_W-1:0] throttle_rise;
  logic           [        THROTTLE_LEVELS-1:0][ DEPTH_W-1:0] throttle_release;
  logic           [        THROTTLE_LEVELS-1:0][ CYCLE_W-1:0] grant_spacing;
  logic           [                CYCLE_W-1:0]               rate_hyst;
  logic           [            AVG_SHIFT_W-1:0]               avg_shift;

  // Weight table
  cal_table_t                                                 shadow_table;
  logic                                                       table_pending;
  logic                                                       table_copy;
  logic           [                  GEN_W-1:0]               table_generation;
  logic                                                       table_ready;
  logic                                                       config_write;
  logic                                                       correlate;
  logic                                                       window_correlate;
  logic           [             STAB_TYPES-1:0][WEIGHT_W-1:0] corr_weight;
  cal_rows_t                                                  weights_x;
  cal_rows_t                                                  weights_z;

  // Register crossing
  logic                                                       cross_req;
  logic           [APB_ADDR_W-1:CROSS_ADDR_LSB]               cross_addr;
  logic                                                       cross_write;
  logic           [             APB_DATA_W-1:0]               cross_wdata;
  logic           [             APB_STRB_W-1:0]               cross_strb;
  logic                                                       cross_ack;
  logic           [             APB_DATA_W-1:0]               cross_rdata;
  logic                                                       cross_error;
  logic                                                       core_ready;
  logic                                                       core_irq;

  // Ingest to detection
  logic                                                       rec_valid;
  logic                                                       rec_ready;
  round_rec_t                                                 rec;
  logic                                                       detect_ready_x;
  logic                                                       detect_ready_z;
  logic                                                       detect_valid_x;
  logic                                                       detect_valid_z;
  detect_out_t                                                detect_x;
  detect_out_t                                                detect_z;
  logic                                                       hot_rise_x;
  logic                                                       hot_rise_z;
  logic                                                       first_round;

  // Queue
  logic                                                       queue_rd_valid;
  logic           [           QUEUE_ADDR_W-1:0]               queue_rd_offset;
  logic                                                       queue_rd_data_valid;
  queue_rec_t                                                 queue_rd_rec;
  logic                                                       queue_release;
  logic           [                LAYER_W-1:0]               queue_release_count;
  logic           [                DEPTH_W-1:0]               depth;
  logic                                                       newest_final;

  // Window to decoders
  logic                                                       window_open;
  logic                                                       load_valid_x;
  logic                                                       load_valid_z;
  logic                                                       load_ready_x;
  logic                                                       load_ready_z;
  layer_load_t                                                load_x;
  layer_load_t                                                load_z;
  logic                                                       launch;
  window_shape_t                                              shape_x;
  window_shape_t                                              shape_z;
  logic                                                       corr_valid_x;
  logic                                                       corr_ready_x;
  correction_t                                                corr_x;
  logic                                                       corr_valid_z;
  logic                                                       corr_ready_z;
  correction_t                                                corr_z;
  logic                                                       decode_done_x;
  logic                                                       decode_done_z;
  decode_status_e                                             decode_status_x;
  decode_status_e                                             decode_status_z;

  // Correlated decoding
  logic                                                       corr_first_x;
  logic                                                       corr_first_z;
  logic                                                       first_done_x;
  logic                                                       first_done_z;
  mark_status_t                                               mark_status_x;
  mark_status_t                                               mark_status_z;
  logic                                                       mark_valid_x;
  logic                                                       mark_valid_z;
  mark_t                                                      mark_x;
  mark_t                                                      mark_z;
  logic                                                       marks_end_x;
  logic                                                       marks_end_z;
  logic                                                       mark_overflow_x;
  logic                                                       mark_overflow_z;

  // Window outputs
  logic                                                       trace_x_valid;
  trace_t                                                     trace_x;
  logic                                                       trace_z_valid;
  trace_t                                                     trace_z;
  logic                                                       frame_x_valid;
  logic                                                       frame_z_valid;
  logic                                                       final_valid;
  logic           [                ROUND_W-1:0]               final_round;
  basis_e                                                     final_basis;
  logic                                                       final_raw;
  logic                                                       window_launch;
  logic                                                       window_commit;
  logic           [                ROUND_W-1:0]               commit_round;
  logic                                                       commit_any;
  logic                                                       experiment_done;

  // Monitor and status
  logic           [            LOST_CAUSES-1:0]               lost_event;
  logic           [            LOST_CAUSES-1:0]               lost_cause;
  stall_reason_e                                              stall_reason;
  logic           [                CYCLE_W-1:0]               avg_decode;
  logic           [                CYCLE_W-1:0]               max_decode;
  logic           [                DEPTH_W-1:0]               peak_depth;
  logic                                                       outcome_valid;
  basis_e                                                     outcome_basis;
  logic                                                       outcome_value;
  logic                                                       outcome_raw;
  ff_status_e                                                 ff_rsp_status;

  // Event pulses
  logic                                                       lost_link;
  logic                                                       lost_start;
  logic                                                       lost_overflow;
  logic                                                       lost_budget;
  logic                                                       lost_capped;
  logic                                                       count_ok;
  logic                                                       count_crc;
  logic                                                       count_length;
  logic                                                       count_header;
  logic                                                       count_duplicate;
  logic                                                       count_late;
  logic                                                       count_timeout;
  logic                                                       count_gap;
  logic                                                       count_request;

  // APB front end
  amb_apb_bridge u_apb_bridge (
      .i_pclk      (i_pclk),
      .i_presetn   (i_presetn),
      .i_psel      (i_psel),
      .i_penable   (i_penable),
      .i_pwrite    (i_pwrite),
      .i_paddr     (i_paddr),
      .i_pwdata    (i_pwdata),
      .i_pstrb     (i_pstrb),
      .o_prdata    (o_prdata),
      .o_pready    (o_pready),
      .o_pslverr   (o_pslverr),
      .o_irq       (o_irq),
      .o_req       (cross_req),
      .o_addr      (cross_addr),
      .o_write     (cross_write),
      .o_wdata     (cross_wdata),
      .o_strb      (cross_strb),
      .i_ack       (cross_ack),
      .i_rdata     (cross_rdata),
      .i_error     (cross_error),
      .i_core_ready(core_ready),
      .i_irq       (core_irq)
  );

  // Register file
  amb_regs #(
      .INIT_UNITS(INIT_UNITS)
  ) u_regs (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_req                 (cross_req),
      .i_addr                (cross_addr),
      .i_write               (cross_write),
      .i_wdata               (cross_wdata),
      .i_strb                (cross_strb),
      .o_ack                 (cross_ack),
      .o_rdata               (cross_rdata),
      .o_error               (cross_error),
      .o_core_ready          (core_ready),
      .o_irq                 (core_irq),
      .i_init_done           (init_done),
      .o_enable              (enable),
      .o_run                 (run),
      .o_start               (start),
      .o_initializing        (initializing),
      .o_distance            (distance),
      .o_init_basis          (init_basis),
      .o_correlate           (correlate),
      .o_round_period        (round_period),
      .o_round_timeout       (round_timeout),
      .o_start_timeout       (start_timeout),
      .o_link_limit          (link_limit),
      .o_window_budget       (window_budget),
      .o_cluster_cap         (cluster_cap),
      .o_hot_threshold       (hot_threshold),
      .o_stall_depth_rise    (stall_depth_rise),
      .o_stall_depth_release (stall_depth_release),
      .o_stall_time          (stall_time),
      .o_throttle_rise       (throttle_rise),
      .o_throttle_release    (throttle_release),
      .o_grant_spacing       (grant_spacing),
      .o_rate_hyst           (rate_hyst),
      .o_avg_shift           (avg_shift),
      .i_patch_lost          (patch_lost),
      .i_lost_cause          (lost_cause),
      .i_stall               (o_stall),
      .i_stall_reason        (stall_reason),
      .i_throttle_level      (o_throttle_level),
      .i_depth               (depth),
      .i_peak_depth          (peak_depth),
      .i_commit_any          (commit_any),
      .i_commit_round        (commit_round),
      .i_final_valid         (outcome_valid),
      .i_final_basis         (outcome_basis),
      .i_final_outcome       (outcome_value),
      .i_final_raw           (outcome_raw),
      .i_avg_decode          (avg_decode),
      .i_max_decode          (max_decode),
      .i_done                (experiment_done),
      .i_irq_hot             (hot_rise_x | hot_rise_z),
      .i_count_frames_ok     (count_ok),
      .i_count_crc_errors    (count_crc),
      .i_count_length_errors (count_length),
      .i_count_header_errors (count_header),
      .i_count_duplicates    (count_duplicate),
      .i_count_late_frames   (count_late),
      .i_count_gap_rounds    (count_gap),
      .i_count_timeout_rounds(count_timeout),
      .i_count_windows       (window_commit),
      .i_count_grants        (o_tinj_grant),
      .i_count_ff_requests   (count_request),
      .i_count_mark_overflows({mark_overflow_z, mark_overflow_x}),
      .o_shadow              (shadow_table),
      .o_table_pending       (table_pending),
      .o_config_write        (config_write),
      .i_table_copy          (table_copy),
      .i_table_generation    (table_generation)
  );

  // Active weight table and its expansion
  amb_calib u_calib (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (enable),
      .i_distance    (distance),
      .i_config_write(config_write),
      .i_shadow      (shadow_table),
      .i_pending     (table_pending),
      .i_commit      (window_commit),
      .o_copy        (table_copy),
      .o_generation  (table_generation),
      .o_corr_weight (corr_weight),
      .o_rows_x      (weights_x),
      .o_rows_z      (weights_z),
      .o_ready       (table_ready)
  );

  // Syndrome ingest
  amb_ingest u_ingest (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_s_tvalid       (i_s_tvalid),
      .o_s_tready       (o_s_tready),
      .i_s_tdata        (i_s_tdata),
      .i_s_tlast        (i_s_tlast),
      .i_run            (run),
      .i_start          (start),
      .i_enable         (enable),
      .i_patch_lost     (patch_lost),
      .i_initializing   (initializing),
      .i_distance       (distance),
      .i_round_timeout  (round_timeout),
      .i_start_timeout  (start_timeout),
      .i_link_limit     (link_limit),
      .o_rec_valid      (rec_valid),
      .i_rec_ready      (rec_ready),
      .o_rec            (rec),
      .o_first_round    (first_round),
      .o_lost_link      (lost_link),
      .o_lost_start     (lost_start),
      .o_count_ok       (count_ok),
      .o_count_crc      (count_crc),
      .o_count_length   (count_length),
      .o_count_header   (count_header),
      .o_count_duplicate(count_duplicate),
      .o_count_late     (count_late),
      .o_count_timeout  (count_timeout),
      .o_count_gap      (count_gap)
  );

  // Take a record when both detection units are free
  assign rec_ready = detect_ready_x & detect_ready_z;

  // Detection, X type
  amb_detect #(
      .TYPE(TYPE_X)
  ) u_detect_x (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run),
      .i_start        (start),
      .i_distance     (distance),
      .i_init_basis   (init_basis),
      .i_hot_threshold(hot_threshold),
      .i_valid        (rec_valid & rec_ready),
      .o_ready        (detect_ready_x),
      .i_rec          (rec),
      .o_valid        (detect_valid_x),
      .o_out          (detect_x),
      .o_hot_rise     (hot_rise_x),
      .o_init_done    (init_done[0])
  );

  // Detection, Z type
  amb_detect #(
      .TYPE(TYPE_Z)
  ) u_detect_z (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run),
      .i_start        (start),
      .i_distance     (distance),
      .i_init_basis   (init_basis),
      .i_hot_threshold(hot_threshold),
      .i_valid        (rec_valid & rec_ready),
      .o_ready        (detect_ready_z),
      .i_rec          (rec),
      .o_valid        (detect_valid_z),
      .o_out          (detect_z),
      .o_hot_rise     (hot_rise_z),
      .o_init_done    (init_done[1])
  );

  // Syndrome queue
  amb_synq u_synq (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_run          (run),
      .i_wr_valid     (detect_valid_x),
      .i_wr_x         (detect_x),
      .i_wr_z         (detect_z),
      .i_rd_valid     (queue_rd_valid),
      .i_rd_offset    (queue_rd_offset),
      .o_rd_valid     (queue_rd_data_valid),
      .o_rd_rec       (queue_rd_rec),
      .i_release      (queue_release),
      .i_release_count(queue_release_count),
      .o_depth        (depth),
      .o_newest_final (newest_final),
      .o_overflow     (lost_overflow)
  );

  // Window manager
  amb_window u_window (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_run             (run),
      .i_start           (start),
      .i_distance        (distance),
      .i_init_basis      (init_basis),
      .i_window_budget   (window_budget),
      .i_table_ready     (table_ready),
      .i_table_generation(table_generation),
      .i_correlate       (correlate),
      .o_rd_valid        (queue_rd_valid),
      .o_rd_offset       (queue_rd_offset),
      .i_rd_valid        (queue_rd_data_valid),
      .i_rd_rec          (queue_rd_rec),
      .o_release         (queue_release),
      .o_release_count   (queue_release_count),
      .i_depth           (depth),
      .i_newest_final    (newest_final),
      .o_open            (window_open),
      .o_load_valid_x    (load_valid_x),
      .o_load_valid_z    (load_valid_z),
      .i_load_ready_x    (load_ready_x),
      .i_load_ready_z    (load_ready_z),
      .o_load_x          (load_x),
      .o_load_z          (load_z),
      .o_launch          (launch),
      .o_shape_x         (shape_x),
      .o_shape_z         (shape_z),
      .o_correlate       (window_correlate),
      .i_corr_valid_x    (corr_valid_x),
      .o_corr_ready_x    (corr_ready_x),
      .i_corr_x          (corr_x),
      .i_corr_valid_z    (corr_valid_z),
      .o_corr_ready_z    (corr_ready_z),
      .i_corr_z          (corr_z),
      .i_corr_first_x    (corr_first_x),
      .i_corr_first_z    (corr_first_z),
      .i_first_done_x    (first_done_x),
      .i_first_done_z    (first_done_z),
      .i_done_x          (decode_done_x),
      .i_done_z          (decode_done_z),
      .i_status_x        (decode_status_x),
      .i_status_z        (decode_status_z),
      .i_mark_status_x   (mark_status_x),
      .i_mark_status_z   (mark_status_z),
      .o_mark_valid_x    (mark_valid_x),
      .o_mark_x          (mark_x),
      .o_marks_end_x     (marks_end_x),
      .o_mark_valid_z    (mark_valid_z),
      .o_mark_z          (mark_z),
      .o_marks_end_z     (marks_end_z),
      .o_trace_x_valid   (trace_x_valid),
      .o_trace_x         (trace_x),
      .o_trace_z_valid   (trace_z_valid),
      .o_trace_z         (trace_z),
      .o_final_valid     (final_valid),
      .o_final_round     (final_round),
      .o_final_basis     (final_basis),
      .o_final_raw       (final_raw),
      .o_window_launch   (window_launch),
      .o_window_commit   (window_commit),
      .o_mark_overflow_x (mark_overflow_x),
      .o_mark_overflow_z (mark_overflow_z),
      .o_commit_round    (commit_round),
      .o_commit_any      (commit_any),
      .o_done            (experiment_done),
      .o_lost_budget     (lost_budget),
      .o_lost_capped     (lost_capped)
  );

  // Decoder, X type
  amb_decoder #(
      .TYPE (TYPE_X),
      .LANES(DECODER_LANES)
  ) u_decoder_x (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_distance   (distance),
      .i_cluster_cap(cluster_cap),
      .i_run        (run),
      .i_open       (window_open),
      .i_load_valid (load_valid_x),
      .o_load_ready (load_ready_x),
      .i_load       (load_x),
      .i_launch     (launch),
      .i_shape      (shape_x),
      .i_correlate  (window_correlate),
      .i_corr_weight(corr_weight[TYPE_X]),
      .i_weights    (weights_x),
      .o_corr_valid (corr_valid_x),
      .i_corr_ready (corr_ready_x),
      .o_corr       (corr_x),
      .o_corr_first (corr_first_x),
      .o_first_done (first_done_x),
      .o_done       (decode_done_x),
      .o_status     (decode_status_x),
      .o_busy       (),
      .o_init_done  (init_done[2]),
      .o_passes     (),
      .o_mark_cycles(),
      .i_mark_valid (mark_valid_x),
      .i_mark       (mark_x),
      .i_marks_end  (marks_end_x),
      .o_mark_status(mark_status_x)
  );

  // Decoder, Z type
  amb_decoder #(
      .TYPE (TYPE_Z),
      .LANES(DECODER_LANES)
  ) u_decoder_z (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_distance   (distance),
      .i_cluster_cap(cluster_cap),
      .i_run        (run),
      .i_open       (window_open),
      .i_load_valid (load_valid_z),
      .o_load_ready (load_ready_z),
      .i_load       (load_z),
      .i_launch     (launch),
      .i_shape      (shape_z),
      .i_correlate  (window_correlate),
      .i_corr_weight(corr_weight[TYPE_Z]),
      .i_weights    (weights_z),
      .o_corr_valid (corr_valid_z),
      .i_corr_ready (corr_ready_z),
      .o_corr       (corr_z),
      .o_corr_first (corr_first_z),
      .o_first_done (first_done_z),
      .o_done       (decode_done_z),
      .o_status     (decode_status_z),
      .o_busy       (),
      .o_init_done  (init_done[3]),
      .o_passes     (),
      .o_mark_cycles(),
      .i_mark_valid (mark_valid_z),
      .i_mark       (mark_z),
      .i_marks_end  (marks_end_z),
      .o_mark_status(mark_status_z)
  );


  // Frame tracker, fed with the corrections of the committed pass as the window manager collects
  // them, so that it answers from the commit without waiting for the trace
  assign frame_x_valid = corr_valid_x && corr_ready_x && !corr_first_x;
  assign frame_z_valid = corr_valid_z && corr_ready_z && !corr_first_z;

  amb_frame u_frame (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_run           (run),
      .i_start         (start),
      .i_enable        (enable),
      .i_patch_lost    (patch_lost),
      .i_distance      (distance),
      .i_corr_x_valid  (frame_x_valid),
      .i_corr_x        (corr_x),
      .i_corr_z_valid  (frame_z_valid),
      .i_corr_z        (corr_z),
      .i_commit        (window_commit),
      .i_commit_round  (commit_round),
      .i_final_valid   (final_valid),
      .i_final_round   (final_round),
      .i_final_basis   (final_basis),
      .i_final_raw     (final_raw),
      .i_ff_req_valid  (i_ff_req_valid),
      .o_ff_req_ready  (o_ff_req_ready),
      .i_ff_req_round  (i_ff_req_round),
      .i_ff_req_basis  (basis_e'(i_ff_req_basis)),
      .i_ff_req_raw    (i_ff_req_raw),
      .i_ff_req_tag    (i_ff_req_tag),
      .o_ff_rsp_valid  (o_ff_rsp_valid),
      .i_ff_rsp_ready  (i_ff_rsp_ready),
      .o_ff_rsp_tag    (o_ff_rsp_tag),
      .o_ff_rsp_outcome(o_ff_rsp_outcome),
      .o_ff_rsp_status (ff_rsp_status),
      .o_final_valid   (outcome_valid),
      .o_final_basis   (outcome_basis),
      .o_final_outcome (outcome_value),
      .o_final_raw     (outcome_raw),
      .o_count_request (count_request)
  );

  // Patch-lost events by cause
  always_comb begin
    lost_event                = '0;
    lost_event[LOST_OVERFLOW] = lost_overflow;
    lost_event[LOST_BUDGET]   = lost_budget;
    lost_event[LOST_CAPPED]   = lost_capped;
    lost_event[LOST_LINK]     = lost_link;
    lost_event[LOST_START]    = lost_start;
  end

  // Backlog monitor
  amb_monitor u_monitor (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (enable),
      .i_initializing       (initializing),
      .i_start              (start),
      .i_first_round        (first_round),
      .i_depth              (depth),
      .i_window_launch      (window_launch),
      .i_window_commit      (window_commit),
      .i_lost_event         (lost_event),
      .i_distance           (distance),
      .i_round_period       (round_period),
      .i_throttle_rise      (throttle_rise),
      .i_throttle_release   (throttle_release),
      .i_grant_spacing      (grant_spacing),
      .i_rate_hyst          (rate_hyst),
      .i_avg_shift          (avg_shift),
      .i_stall_depth_rise   (stall_depth_rise),
      .i_stall_depth_release(stall_depth_release),
      .i_stall_time         (stall_time),
      .i_tinj_req           (i_tinj_req),
      .o_tinj_grant         (o_tinj_grant),
      .o_throttle_level     (o_throttle_level),
      .o_stall              (o_stall),
      .o_stall_reason       (stall_reason),
      .o_patch_lost         (patch_lost),
      .o_lost_cause         (lost_cause),
      .o_avg_decode         (avg_decode),
      .o_max_decode         (max_decode),
      .o_peak_depth         (peak_depth)
  );

  // Output fields
  assign o_patch_lost    = patch_lost;
  assign o_stall_reason  = stall_reason;
  assign o_ff_rsp_status = ff_rsp_status;
  assign o_trace_x_valid = trace_x_valid;
  assign o_trace_x_kind  = trace_x.kind;
  assign o_trace_x_round = trace_x.round;
  assign o_trace_x_index = trace_x.index;
  assign o_trace_x_gen   = trace_x.generation;
  assign o_trace_x_marks = trace_x.marks;
  assign o_trace_z_valid = trace_z_valid;
  assign o_trace_z_kind  = trace_z.kind;
  assign o_trace_z_round = trace_z.round;
  assign o_trace_z_index = trace_z.index;
  assign o_trace_z_gen   = trace_z.generation;
  assign o_trace_z_marks = trace_z.marks;

  // Assertions
`ifndef SYNTHESIS
  a_detect_lockstep :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) detect_valid_x == detect_valid_z)
  else $error("detection units out of step");

  a_no_grant_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tinj_grant && o_stall))
  else $error("T-injection grant while stalled");
`endif

endmodule
