// Window manager

module amb_window
  import amb_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_run,
    input  logic                              i_start,
    input  logic           [      DIST_W-1:0] i_distance,
    input  basis_e                            i_init_basis,
    input  logic           [     CYCLE_W-1:0] i_window_budget,
    input  logic                              i_table_ready,
    input  logic           [       GEN_W-1:0] i_table_generation,
    input  logic                              i_correlate,
    output logic                              o_rd_valid,
    output logic           [QUEUE_ADDR_W-1:0] o_rd_offset,
    input  logic                              i_rd_valid,
    input  queue_rec_t                        i_rd_rec,
    output logic                              o_release,
    output logic           [     LAYER_W-1:0] o_release_count,
    input  logic           [     DEPTH_W-1:0] i_depth,
    input  logic                              i_newest_final,
    output logic                              o_open,
    output logic                              o_load_valid_x,
    output logic                              o_load_valid_z,
    input  logic                              i_load_ready_x,
    input  logic                              i_load_ready_z,
    output layer_load_t                       o_load_x,
    output layer_load_t                       o_load_z,
    output logic                              o_launch,
    output window_shape_t                     o_shape_x,
    output window_shape_t                     o_shape_z,
    output logic                              o_correlate,
    input  logic                              i_corr_valid_x,
    output logic                              o_corr_ready_x,
    input  correction_t                       i_corr_x,
    input  logic                              i_corr_valid_z,
    output logic                              o_corr_ready_z,
    input  correction_t                       i_corr_z,
    input  logic                              i_corr_first_x,
    input  logic                              i_corr_first_z,
    input  logic                              i_first_done_x,
    input  logic                              i_first_done_z,
    input  logic                              i_done_x,
    input  logic                              i_done_z,
    input  decode_status_e                    i_status_x,
    input  decode_status_e                    i_status_z,
    input  mark_status_t                      i_mark_status_x,
    input  mark_status_t                      i_mark_status_z,
    output logic                              o_mark_valid_x,
    output mark_t                             o_mark_x,
    output logic                              o_marks_end_x,
    output logic                              o_mark_valid_z,
    output mark_t                             o_mark_z,
    output logic                              o_marks_end_z,
    output logic                              o_trace_x_valid,
    output trace_t                            o_trace_x,
    output logic                              o_trace_z_valid,
    output trace_t                            o_trace_z,
    output logic                              o_final_valid,
    output logic           [     ROUND_W-1:0] o_final_round,
    output basis_e                            o_final_basis,
    output logic                              o_final_raw,
    output logic                              o_window_launch,
    output logic                              o_window_commit,
    output logic                              o_mark_overflow_x,
    output logic                              o_mark_overflow_z,
    output logic           [     ROUND_W-1:0] o_commit_round,
    output logic                              o_commit_any,
    output logic                              o_done,
    output logic                              o_lost_budget,
    output logic                              o_lost_capped
);

  typedef enum logic [2:0] {
    WIN_IDLE,
    WIN_OPEN,
    WIN_LOAD,
    WIN_DECODE,
    WIN_DONE
  } window_state_e;

  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_STREAM,
    SEND_MARK
  } send_state_e;

  localparam int unsigned ELAPSED_W = CYCLE_W + 1;
  localparam int unsigned LOW_W = LAYER_W + 1;
  localparam int unsigned HIGH_W = ROUND_W - LOW_W;

  window_state_e                 state_r;
  window_state_e                 state_nxt;
  send_state_e                   send_r;
  send_state_e                   send_nxt;

  logic                          clear;
  logic          [   DIST_W-1:0] distance_r;
  basis_e                        init_basis_r;
  logic          [  LAYER_W-1:0] commit_layers;
  logic          [  LAYER_W-1:0] window_layers;

  logic          [  ROUND_W-1:0] head_round_r;
  logic          [  ROUND_W-1:0] head_round_nxt;
  logic          [   HIGH_W-1:0] head_high_plus_r;
  logic                          first_window_r;
  logic                          first_window_nxt;
  logic          [  MAX_ANC-1:0] carry_x_r;
  logic          [  MAX_ANC-1:0] carry_x_nxt;
  logic          [  MAX_ANC-1:0] carry_z_r;
  logic          [  MAX_ANC-1:0] carry_z_nxt;

  logic                          loaded;
  logic                          table_taken_r;
  logic                          table_taken_nxt;
  logic          [    GEN_W-1:0] generation_r;
  logic          [    GEN_W-1:0] generation_nxt;
  logic                          final_window;
  logic          [  LAYER_W-1:0] final_layer;
  basis_e                        final_basis;
  logic                          final_raw;
  logic          [  MAX_ANC-1:0] toggles_x;
  logic          [  MAX_ANC-1:0] toggles_z;

  logic                          launch_r;
  logic                          launch_nxt;
  logic                          queued;
  logic                          timing_r;
  logic                          timing_nxt;
  logic                          window_launch_r;
  logic                          window_launch_nxt;
  window_shape_t                 shape_x_r;
  window_shape_t                 shape_x_nxt;
  window_shape_t                 shape_z_r;
  window_shape_t                 shape_z_nxt;
  logic          [ELAPSED_W-1:0] elapsed_r;
  logic          [ELAPSED_W-1:0] elapsed_nxt;
  logic                          over_budget;
  logic                          done_x_r;
  logic                          done_x_nxt;
  logic                          done_z_r;
  logic                          done_z_nxt;
  logic                          capped_r;
  logic                          capped_nxt;
  logic                          budget_lost_r;
  logic                          budget_lost_nxt;
  logic                          lost_budget_r;
  logic                          lost_budget_nxt;
  logic                          lost_capped_r;
  logic                          lost_capped_nxt;
  logic                          done_both;
  logic                          commit;
  logic          [  LAYER_W-1:0] commit_count;

  logic                          release_r;
  logic                          release_nxt;
  logic          [  LAYER_W-1:0] release_count_r;
  logic          [  LAYER_W-1:0] release_count_nxt;
  logic                          window_commit_r;
  logic                          window_commit_nxt;
  logic          [  ROUND_W-1:0] commit_round_r;
  logic          [  ROUND_W-1:0] commit_round_nxt;
  logic                          commit_any_r;
  logic                          commit_any_nxt;

  logic          [  ROUND_W-1:0] send_first_r;
  logic          [  ROUND_W-1:0] send_first_nxt;
  logic          [  LAYER_W-1:0] send_count_r;
  logic          [  LAYER_W-1:0] send_count_nxt;
  logic          [    GEN_W-1:0] send_generation_r;
  logic          [    GEN_W-1:0] send_generation_nxt;
  logic          [  ROUND_W-1:0] final_round_r;
  logic          [  ROUND_W-1:0] final_round_nxt;
  basis_e                        final_basis_r;
  basis_e                        final_basis_nxt;
  logic                          final_raw_r;
  logic                          final_raw_nxt;
  logic                          final_valid_r;
  logic                          final_valid_nxt;
  logic                          marker;
  logic                          idle_x;
  logic                          idle_z;

  logic                          correlate_r;
  logic                          correlate_nxt;
  logic                          collect_x;
  logic                          collect_z;
  logic                          ring_valid_x;
  logic                          ring_valid_z;
  logic                          ring_ready_x;
  logic                          ring_ready_z;
  logic                          take_x;
  logic                          take_z;
  logic                          no_graph_x;
  logic                          no_graph_z;
  logic                          capped_first;
  logic                          capped_done;
  mark_status_t                  send_marks_x_r;
  mark_status_t                  send_marks_x_nxt;
  mark_status_t                  send_marks_z_r;
  mark_status_t                  send_marks_z_nxt;
  logic                          mark_overflow_x_r;
  logic                          mark_overflow_x_nxt;
  logic                          mark_overflow_z_r;
  logic                          mark_overflow_z_nxt;

  // Copy the configuration, which changes only while disabled, so the round arithmetic and the
  // layer outputs start at registers. A window reads it two cycles after the start at the earliest.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      distance_r   <= DIST_W'(MAX_DISTANCE);
      init_basis_r <= BASIS_Z;
    end else begin
      distance_r   <= i_distance;
      init_basis_r <= i_init_basis;
    end
  end

  assign clear         = !i_run || i_start;
  assign commit_layers = LAYER_W'(distance_r);
  assign window_layers = {distance_r, 1'b0};

  // Layers from the queue
  amb_window_load u_load (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_clear       (clear || state_r == WIN_OPEN),
      .i_enable      (state_r == WIN_LOAD),
      .i_offer       (table_taken_r),
      .i_distance    (distance_r),
      .i_init_basis  (init_basis_r),
      .i_first_window(first_window_r),
      .i_carry_x     (carry_x_r),
      .i_carry_z     (carry_z_r),
      .i_depth       (i_depth),
      .o_rd_valid    (o_rd_valid),
      .o_rd_offset   (o_rd_offset),
      .i_rd_valid    (i_rd_valid),
      .i_rd_rec      (i_rd_rec),
      .o_load_valid_x(o_load_valid_x),
      .o_load_valid_z(o_load_valid_z),
      .i_load_ready_x(i_load_ready_x),
      .i_load_ready_z(i_load_ready_z),
      .o_load_x      (o_load_x),
      .o_load_z      (o_load_z),
      .o_complete    (loaded),
      .o_final       (final_window),
      .o_final_layer (final_layer),
      .o_final_basis (final_basis),
      .o_final_raw   (final_raw)
  );

  // Send pass-1 corrections to the other type as marks, and the rest to the commit filter
  assign collect_x = (state_r == WIN_DECODE) && !done_x_r;
  assign collect_z = (state_r == WIN_DECODE) && !done_z_r;
  assign ring_valid_x = i_corr_valid_x && !i_corr_first_x;
  assign ring_valid_z = i_corr_valid_z && !i_corr_first_z;
  assign o_corr_ready_x = i_corr_first_x ? take_x : ring_ready_x;
  assign o_corr_ready_z = i_corr_first_z ? take_z : ring_ready_z;

  // A type without a layer of detectors has no graph and no pass 1
  assign no_graph_x = (shape_x_r.layers == '0) || (shape_x_r.layers == LAYER_W'(1)
      && shape_x_r.bottom_open);
  assign no_graph_z = (shape_z_r.layers == '0) || (shape_z_r.layers == LAYER_W'(1)
      && shape_z_r.bottom_open);

  amb_window_marks u_marks_x (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_launch    (launch_r),
      .i_correlate (correlate_r),
      .i_no_graph  (no_graph_x),
      .i_collect   (collect_x),
      .i_corr_valid(i_corr_valid_x),
      .i_corr_first(i_corr_first_x),
      .i_corr      (i_corr_x),
      .o_take      (take_x),
      .i_first_done(i_first_done_x),
      .o_mark_valid(o_mark_valid_z),
      .o_mark      (o_mark_z),
      .o_marks_end (o_marks_end_z)
  );

  amb_window_marks u_marks_z (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_clear     (clear),
      .i_launch    (launch_r),
      .i_correlate (correlate_r),
      .i_no_graph  (no_graph_z),
      .i_collect   (collect_z),
      .i_corr_valid(i_corr_valid_z),
      .i_corr_first(i_corr_first_z),
      .i_corr      (i_corr_z),
      .o_take      (take_z),
      .i_first_done(i_first_done_z),
      .o_mark_valid(o_mark_valid_x),
      .o_mark      (o_mark_x),
      .o_marks_end (o_marks_end_x)
  );

  // Committed corrections of each type
  amb_window_ring u_ring_x (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_distance         (distance_r),
      .i_launch           (launch_r),
      .i_final_window     (final_window),
      .i_collect          (collect_x),
      .i_corr_valid       (ring_valid_x),
      .o_corr_ready       (ring_ready_x),
      .i_corr             (i_corr_x),
      .o_carry            (toggles_x),
      .i_commit           (commit),
      .i_first_round      (send_first_r),
      .i_marker           (marker),
      .i_marker_count     (send_count_r),
      .i_marker_generation(send_generation_r),
      .i_marker_marks     (send_marks_x_r),
      .o_idle             (idle_x),
      .o_trace_valid      (o_trace_x_valid),
      .o_trace            (o_trace_x)
  );

  amb_window_ring u_ring_z (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_clear            (clear),
      .i_distance         (distance_r),
      .i_launch           (launch_r),
      .i_final_window     (final_window),
      .i_collect          (collect_z),
      .i_corr_valid       (ring_valid_z),
      .o_corr_ready       (ring_ready_z),
      .i_corr             (i_corr_z),
      .o_carry            (toggles_z),
      .i_commit           (commit),
      .i_first_round      (send_first_r),
      .i_marker           (marker),
      .i_marker_count     (send_count_r),
      .i_marker_generation(send_generation_r),
      .i_marker_marks     (send_marks_z_r),
      .o_idle             (idle_z),
      .o_trace_valid      (o_trace_z_valid),
      .o_trace            (o_trace_z)
  );

  // Launch once the queue holds the window's last record, which is round kd+2d-1 or a FINAL
  // record. The queue releases the previous window by the first load cycle, so the depth then
  // counts from the window's first round.
  assign queued = (i_depth >= DEPTH_W'(window_layers)) || i_newest_final;

  // Commit once both types are done, within budget and after the previous window's trace.
  // Elapsed starts at 1 with the window launch pulse, so it equals the launch-to-commit time of a
  // commit decided in this cycle.
  // A commit may come in the cycle of the last done pulse, because a decoder's last correction
  // is accepted at least a cycle before its done, so the carry and the ring already hold it.
  assign over_budget = timing_r && (elapsed_r > ELAPSED_W'(i_window_budget));
  assign done_both = (done_x_r || i_done_x) && (done_z_r || i_done_z);
  assign commit = (state_r == WIN_DECODE) && done_both && !capped_r && !capped_done && !over_budget
      && (send_r == SEND_IDLE) && !clear;
  assign commit_count = final_window ? final_layer + 1'b1 : commit_layers;

  // Add a layer count to the head round without a carry chain.
  // The high part takes a registered increment, which is current because the head round changes
  // only at a commit or a start, several cycles before the next commit.
  function automatic logic [ROUND_W-1:0] head_plus(
      logic [ROUND_W-1:0] head, logic [HIGH_W-1:0] head_high_plus, logic [LAYER_W-1:0] layers);
    logic [LOW_W:0] low;
    low = {1'b0, head[LOW_W-1:0]} + (LOW_W + 1)'(layers);
    return {low[LOW_W] ? head_high_plus : head[ROUND_W-1:LOW_W], low[LOW_W-1:0]};
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_high_plus_r <= HIGH_W'(1);
    end else begin
      head_high_plus_r <= head_round_r[ROUND_W-1:LOW_W] + 1'b1;
    end
  end

  // Shape of each type's window
  function automatic window_shape_t shape_of(
      stab_type_e stab_type, logic first_window, basis_e init, logic final_flag,
      logic [LAYER_W-1:0] top_layer, basis_e measured, logic [LAYER_W-1:0] full_layers);
    window_shape_t shape;
    logic          fixed_type;
    logic          measured_type;
    fixed_type        = (stab_type == TYPE_Z) == (init == BASIS_Z);
    measured_type     = (stab_type == TYPE_Z) == (measured == BASIS_Z);
    shape.bottom_open = first_window && !fixed_type;
    shape.top_open    = 1'b1;
    shape.layers      = full_layers;
    if (final_flag) begin
      shape.layers   = measured_type ? top_layer + 1'b1 : top_layer;
      shape.top_open = !measured_type;
    end
    return shape;
  endfunction

  // Take the table for the window once its expansion has finished. The queue reads go ahead
  // meanwhile, and only the layers wait, because loading applies the table's zero weights.
  always_comb begin
    table_taken_nxt = table_taken_r;
    generation_nxt  = generation_r;
    if (state_r == WIN_LOAD && !table_taken_r && i_table_ready) begin
      table_taken_nxt = 1'b1;
      generation_nxt  = i_table_generation;
    end
    if (clear || state_r == WIN_OPEN) begin
      table_taken_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_taken_r <= 1'b0;
      generation_r  <= '0;
    end else begin
      table_taken_r <= table_taken_nxt;
      generation_r  <= generation_nxt;
    end
  end

  // A capped cluster still odd at the end of either pass loses the patch
  assign capped_first = (i_first_done_x && i_status_x == DECODE_CAPPED)
      || (i_first_done_z && i_status_z == DECODE_CAPPED);
  assign capped_done = (i_done_x && i_status_x == DECODE_CAPPED)
      || (i_done_z && i_status_z == DECODE_CAPPED);

  // Window sequence
  always_comb begin
    state_nxt           = state_r;
    head_round_nxt      = head_round_r;
    first_window_nxt    = first_window_r;
    carry_x_nxt         = carry_x_r;
    carry_z_nxt         = carry_z_r;
    launch_nxt          = 1'b0;
    timing_nxt          = timing_r;
    window_launch_nxt   = 1'b0;
    shape_x_nxt         = shape_x_r;
    shape_z_nxt         = shape_z_r;
    elapsed_nxt         = elapsed_r;
    done_x_nxt          = done_x_r;
    done_z_nxt          = done_z_r;
    capped_nxt          = capped_r;
    budget_lost_nxt     = budget_lost_r;
    lost_budget_nxt     = 1'b0;
    lost_capped_nxt     = 1'b0;
    release_nxt         = 1'b0;
    release_count_nxt   = release_count_r;
    window_commit_nxt   = 1'b0;
    commit_round_nxt    = commit_round_r;
    commit_any_nxt      = commit_any_r;
    correlate_nxt       = correlate_r;
    mark_overflow_x_nxt = 1'b0;
    mark_overflow_z_nxt = 1'b0;

    case (state_r)
      WIN_OPEN: begin
        state_nxt = WIN_LOAD;
      end
      WIN_LOAD: begin
        // Time the window from its launch, while its layers still load
        if (!timing_r && queued) begin
          timing_nxt        = 1'b1;
          window_launch_nxt = 1'b1;
          elapsed_nxt       = ELAPSED_W'(1);
          budget_lost_nxt   = 1'b0;
        end else if (timing_r && elapsed_r != '1) begin
          elapsed_nxt = elapsed_r + 1'b1;
        end
        if (over_budget && !budget_lost_r) begin
          budget_lost_nxt = 1'b1;
          lost_budget_nxt = 1'b1;
        end

        // Start the decoders once every layer is loaded, unless the budget has run out
        if (loaded && !over_budget) begin
          state_nxt = WIN_DECODE;
          launch_nxt = 1'b1;
          shape_x_nxt = shape_of(
            TYPE_X,
            first_window_r,
            init_basis_r,
            final_window,
            final_layer,
            final_basis,
            window_layers
          );
          shape_z_nxt = shape_of(
            TYPE_Z,
            first_window_r,
            init_basis_r,
            final_window,
            final_layer,
            final_basis,
            window_layers
          );
          correlate_nxt = i_correlate;
          done_x_nxt = 1'b0;
          done_z_nxt = 1'b0;
          capped_nxt = 1'b0;
        end
      end
      WIN_DECODE: begin
        if (elapsed_r != '1) begin
          elapsed_nxt = elapsed_r + 1'b1;
        end
        if (i_done_x) begin
          done_x_nxt = 1'b1;
        end
        if (i_done_z) begin
          done_z_nxt = 1'b1;
        end
        if (capped_first || capped_done) begin
          capped_nxt      = 1'b1;
          lost_capped_nxt = !capped_r;
        end
        if (over_budget && !budget_lost_r) begin
          budget_lost_nxt = 1'b1;
          lost_budget_nxt = 1'b1;
        end

        if (commit) begin
          release_nxt         = 1'b1;
          release_count_nxt   = commit_count;
          window_commit_nxt   = 1'b1;
          mark_overflow_x_nxt = correlate_r && i_mark_status_x.overflow;
          mark_overflow_z_nxt = correlate_r && i_mark_status_z.overflow;
          commit_round_nxt    = head_plus(head_round_r, head_high_plus_r, commit_count - 1'b1);
          commit_any_nxt      = 1'b1;
          head_round_nxt      = head_plus(head_round_r, head_high_plus_r, commit_layers);
          first_window_nxt    = 1'b0;
          timing_nxt          = 1'b0;
          carry_x_nxt         = toggles_x;
          carry_z_nxt         = toggles_z;
          state_nxt           = final_window ? WIN_DONE : WIN_OPEN;
        end
      end
      default: begin
      end
    endcase

    // Start an experiment, or drop everything when the run ends
    if (i_start) begin
      state_nxt        = WIN_OPEN;
      timing_nxt       = 1'b0;
      head_round_nxt   = '0;
      first_window_nxt = 1'b1;
      carry_x_nxt      = '0;
      carry_z_nxt      = '0;
      commit_any_nxt   = 1'b0;
      commit_round_nxt = '0;
    end
    if (!i_run) begin
      state_nxt           = WIN_IDLE;
      launch_nxt          = 1'b0;
      timing_nxt          = 1'b0;
      window_launch_nxt   = 1'b0;
      lost_budget_nxt     = 1'b0;
      lost_capped_nxt     = 1'b0;
      release_nxt         = 1'b0;
      window_commit_nxt   = 1'b0;
      mark_overflow_x_nxt = 1'b0;
      mark_overflow_z_nxt = 1'b0;
      carry_x_nxt         = '0;
      carry_z_nxt         = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r           <= WIN_IDLE;
      head_round_r      <= '0;
      first_window_r    <= 1'b1;
      carry_x_r         <= '0;
      carry_z_r         <= '0;
      launch_r          <= 1'b0;
      timing_r          <= 1'b0;
      window_launch_r   <= 1'b0;
      shape_x_r         <= '0;
      shape_z_r         <= '0;
      elapsed_r         <= '0;
      done_x_r          <= 1'b0;
      done_z_r          <= 1'b0;
      capped_r          <= 1'b0;
      budget_lost_r     <= 1'b0;
      lost_budget_r     <= 1'b0;
      lost_capped_r     <= 1'b0;
      release_r         <= 1'b0;
      release_count_r   <= '0;
      window_commit_r   <= 1'b0;
      commit_round_r    <= '0;
      commit_any_r      <= 1'b0;
      correlate_r       <= 1'b0;
      mark_overflow_x_r <= 1'b0;
      mark_overflow_z_r <= 1'b0;
    end else begin
      state_r           <= state_nxt;
      head_round_r      <= head_round_nxt;
      first_window_r    <= first_window_nxt;
      carry_x_r         <= carry_x_nxt;
      carry_z_r         <= carry_z_nxt;
      launch_r          <= launch_nxt;
      timing_r          <= timing_nxt;
      window_launch_r   <= window_launch_nxt;
      shape_x_r         <= shape_x_nxt;
      shape_z_r         <= shape_z_nxt;
      elapsed_r         <= elapsed_nxt;
      done_x_r          <= done_x_nxt;
      done_z_r          <= done_z_nxt;
      capped_r          <= capped_nxt;
      budget_lost_r     <= budget_lost_nxt;
      lost_budget_r     <= lost_budget_nxt;
      lost_capped_r     <= lost_capped_nxt;
      release_r         <= release_nxt;
      release_count_r   <= release_count_nxt;
      window_commit_r   <= window_commit_nxt;
      commit_round_r    <= commit_round_nxt;
      commit_any_r      <= commit_any_nxt;
      correlate_r       <= correlate_nxt;
      mark_overflow_x_r <= mark_overflow_x_nxt;
      mark_overflow_z_r <= mark_overflow_z_nxt;
    end
  end

  // Send each committed window, its corrections and then both markers, and pass the FINAL record
  // to the frame tracker with the commit. A committed window is sent to the end even when the run
  // ends, and the next commit waits for it.
  always_comb begin
    send_nxt            = send_r;
    send_first_nxt      = send_first_r;
    send_count_nxt      = send_count_r;
    send_generation_nxt = send_generation_r;
    send_marks_x_nxt    = send_marks_x_r;
    send_marks_z_nxt    = send_marks_z_r;
    final_round_nxt     = final_round_r;
    final_basis_nxt     = final_basis_r;
    final_raw_nxt       = final_raw_r;
    final_valid_nxt     = 1'b0;
    marker              = 1'b0;

    case (send_r)
      SEND_IDLE: begin
        if (commit) begin
          send_nxt            = SEND_STREAM;
          send_first_nxt      = head_round_r;
          send_count_nxt      = commit_count;
          send_generation_nxt = generation_r;
          send_marks_x_nxt    = correlate_r ? i_mark_status_x : '0;
          send_marks_z_nxt    = correlate_r ? i_mark_status_z : '0;
          final_valid_nxt     = final_window;
          final_round_nxt     = head_plus(head_round_r, head_high_plus_r, final_layer);
          final_basis_nxt     = final_basis;
          final_raw_nxt       = final_raw;
        end
      end
      SEND_STREAM: begin
        if (idle_x && idle_z) begin
          send_nxt = SEND_MARK;
        end
      end
      SEND_MARK: begin
        marker   = 1'b1;
        send_nxt = SEND_IDLE;
      end
      default: begin
        send_nxt = SEND_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      send_r            <= SEND_IDLE;
      send_first_r      <= '0;
      send_count_r      <= '0;
      send_generation_r <= '0;
      send_marks_x_r    <= '0;
      send_marks_z_r    <= '0;
      final_round_r     <= '0;
      final_basis_r     <= BASIS_Z;
      final_raw_r       <= 1'b0;
      final_valid_r     <= 1'b0;
    end else begin
      send_r            <= send_nxt;
      send_first_r      <= send_first_nxt;
      send_count_r      <= send_count_nxt;
      send_generation_r <= send_generation_nxt;
      send_marks_x_r    <= send_marks_x_nxt;
      send_marks_z_r    <= send_marks_z_nxt;
      final_round_r     <= final_round_nxt;
      final_basis_r     <= final_basis_nxt;
      final_raw_r       <= final_raw_nxt;
      final_valid_r     <= final_valid_nxt;
    end
  end

  // Outputs
  assign o_open            = (state_r == WIN_OPEN);
  assign o_launch          = launch_r;
  assign o_shape_x         = shape_x_r;
  assign o_shape_z         = shape_z_r;
  assign o_correlate       = correlate_r;
  assign o_release         = release_r;
  assign o_release_count   = release_count_r;
  assign o_window_launch   = window_launch_r;
  assign o_window_commit   = window_commit_r;
  assign o_mark_overflow_x = mark_overflow_x_r;
  assign o_mark_overflow_z = mark_overflow_z_r;
  assign o_commit_round    = commit_round_r;
  assign o_commit_any      = commit_any_r;
  assign o_done            = (state_r == WIN_DONE);
  assign o_lost_budget     = lost_budget_r;
  assign o_lost_capped     = lost_capped_r;
  assign o_final_valid     = final_valid_r;
  assign o_final_round     = final_round_r;
  assign o_final_basis     = final_basis_r;
  assign o_final_raw       = final_raw_r;

  // Assertions
`ifndef SYNTHESIS
  a_state_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({state_r, send_r}))
  else $error("window state unknown");

  a_done_after_launch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (i_done_x || i_done_z || i_first_done_x || i_first_done_z) |-> state_r == WIN_DECODE)
  else $error("decoder done outside a window's decode");

  a_first_before_done_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_first_done_x |-> !done_x_r && !i_done_x)
  else $error("X decoder ended pass 1 after its window was done");

  a_first_before_done_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_first_done_z |-> !done_z_r && !i_done_z)
  else $error("Z decoder ended pass 1 after its window was done");

  a_marks_without_correlation :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !correlate_r |-> !o_mark_valid_x && !o_mark_valid_z && !o_marks_end_x && !o_marks_end_z)
  else $error("mark sent in a window without correlation");

  a_overflow_at_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_mark_overflow_x || o_mark_overflow_z |-> window_commit_r)
  else $error("mark overflow counted without a commit");

  a_done_once_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_x |-> !done_x_r)
  else $error("X decoder done twice in one window");

  a_done_once_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done_z |-> !done_z_r)
  else $error("Z decoder done twice in one window");

  a_commit_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    window_commit_r |-> !lost_budget_r && !lost_capped_r)
  else $error("window committed together with a patch-lost event");

  a_final_window_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_window |-> final_layer < window_layers)
  else $error("final window deeper than 2d layers");

  a_launch_before_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WIN_LOAD && loaded |-> timing_r)
  else $error("window loaded before its launch");

  a_timed_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == WIN_DECODE |-> timing_r)
  else $error("window decoded without its launch");

  a_final_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == WIN_LOAD && loaded && final_window |-> i_newest_final)
  else $error("final window launched without a FINAL record at the queue's end");

  a_final_with_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    final_valid_r |-> window_commit_r && o_commit_round == final_round_r)
  else $error("final record apart from the final window's commit");

  a_head_carry :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    commit |-> head_high_plus_r == head_round_r[ROUND_W-1:LOW_W] + 1'b1)
  else $error("head round carry is stale at the commit");

  a_table_before_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (o_load_valid_x || o_load_valid_z) |-> table_taken_r)
  else $error("layer offered before the window took its table");

  a_commit_after_table :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> table_taken_r)
  else $error("window committed without a table");

  a_release_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_r |-> DEPTH_W'(release_count_r) <= i_depth)
  else $error("release of %0d rounds with %0d held", release_count_r, i_depth);
`endif

endmodule
