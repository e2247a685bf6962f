// Register file

module amb_regs
  import amb_pkg::*;
#(
    parameter  int unsigned INIT_UNITS      = 4,
    localparam int unsigned WORD_ADDR_LSB   = 2,
    localparam int unsigned START_TIMEOUT_W = 32,
    localparam int unsigned LINK_LIMIT_W    = 8,
    localparam int unsigned CLUSTER_CAP_W   = NODE_W,
    localparam int unsigned HOT_THRESHOLD_W = 9
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_req,
    input  logic          [APB_ADDR_W-1:WORD_ADDR_LSB]              i_addr,
    input  logic                                                    i_write,
    input  logic          [            APB_DATA_W-1:0]              i_wdata,
    input  logic          [            APB_STRB_W-1:0]              i_strb,
    output logic                                                    o_ack,
    output logic          [            APB_DATA_W-1:0]              o_rdata,
    output logic                                                    o_error,
    output logic                                                    o_core_ready,
    output logic                                                    o_irq,
    input  logic          [            INIT_UNITS-1:0]              i_init_done,
    output logic                                                    o_enable,
    output logic                                                    o_run,
    output logic                                                    o_start,
    output logic                                                    o_initializing,
    output logic          [                DIST_W-1:0]              o_distance,
    output basis_e                                                  o_init_basis,
    output logic                                                    o_correlate,
    output logic          [               CYCLE_W-1:0]              o_round_period,
    output logic          [               CYCLE_W-1:0]              o_round_timeout,
    output logic          [       START_TIMEOUT_W-1:0]              o_start_timeout,
    output logic          [          LINK_LIMIT_W-1:0]              o_link_limit,
    output logic          [               CYCLE_W-1:0]              o_window_budget,
    output logic          [         CLUSTER_CAP_W-1:0]              o_cluster_cap,
    output logic          [       HOT_THRESHOLD_W-1:0]              o_hot_threshold,
    output logic          [               DEPTH_W-1:0]              o_stall_depth_rise,
    output logic          [               DEPTH_W-1:0]              o_stall_depth_release,
    output logic          [               CYCLE_W-1:0]              o_stall_time,
    output logic          [       THROTTLE_LEVELS-1:0][DEPTH_W-1:0] o_throttle_rise,
    output logic          [       THROTTLE_LEVELS-1:0][DEPTH_W-1:0] o_throttle_release,
    output logic          [       THROTTLE_LEVELS-1:0][CYCLE_W-1:0] o_grant_spacing,
    output logic          [               CYCLE_W-1:0]              o_rate_hyst,
    output logic          [           AVG_SHIFT_W-1:0]              o_avg_shift,
    input  logic                                                    i_patch_lost,
    input  logic          [           LOST_CAUSES-1:0]              i_lost_cause,
    input  logic                                                    i_stall,
    input  stall_reason_e                                           i_stall_reason,
    input  logic          [            THROTTLE_W-1:0]              i_throttle_level,
    input  logic          [               DEPTH_W-1:0]              i_depth,
    input  logic          [               DEPTH_W-1:0]              i_peak_depth,
    input  logic                                                    i_commit_any,
    input  logic          [               ROUND_W-1:0]              i_commit_round,
    input  logic                                                    i_final_valid,
    input  basis_e                                                  i_final_basis,
    input  logic                                                    i_final_outcome,
    input  logic                                                    i_final_raw,
    input  logic          [               CYCLE_W-1:0]              i_avg_decode,
    input  logic          [               CYCLE_W-1:0]              i_max_decode,
    input  logic                                                    i_done,
    input  logic                                                    i_irq_hot,
    input  logic                                                    i_count_frames_ok,
    input  logic                                                    i_count_crc_errors,
    input  logic                                                    i_count_length_errors,
    input  logic                                                    i_count_header_errors,
    input  logic                                                    i_count_duplicates,
    input  logic                                                    i_count_late_frames,
    input  logic                                                    i_count_gap_rounds,
    input  logic                                                    i_count_timeout_rounds,
    input  logic                                                    i_count_windows,
    input  logic                                                    i_count_grants,
    input  logic                                                    i_count_ff_requests,
    input  logic          [            STAB_TYPES-1:0]              i_count_mark_overflows,
    output logic                                                    o_config_write,
    output cal_table_t                                              o_shadow,
    output logic                                                    o_table_pending,
    input  logic                                                    i_table_copy,
    input  logic          [                 GEN_W-1:0]              i_table_generation
);

  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned BYTE_W = 8;
  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h414D_4251;

  // Register offsets
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_CONFIG = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_LOST_CAUSE = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_QUEUE_DEPTH = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_COMMIT_ROUND = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_FINAL_OUTCOME = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_DECODE_TIME = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_TABLE_STATUS = 12'h06C;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h0C4;
  localparam int unsigned REG_STRIDE = APB_DATA_W / BYTE_W;

  // Field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;
  localparam int unsigned CTRL_APPLY = 2;
  localparam int unsigned CONFIG_DISTANCE_LSB = 0;
  localparam int unsigned CONFIG_INIT_BASIS = 4;
  localparam int unsigned CONFIG_CORRELATE = 5;
  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_INITIALIZING = 1;
  localparam int unsigned STATUS_RUNNING = 2;
  localparam int unsigned STATUS_DONE = 3;
  localparam int unsigned STATUS_PATCH_LOST = 4;
  localparam int unsigned STATUS_STALL = 5;
  localparam int unsigned STATUS_REASON_LSB = 6;
  localparam int unsigned STATUS_LEVEL_LSB = 9;
  localparam int unsigned FINAL_VALID = 0;
  localparam int unsigned FINAL_BASIS = 1;
  localparam int unsigned FINAL_OUTCOME = 2;
  localparam int unsigned FINAL_RAW = 3;
  localparam int unsigned TABLE_GENERATION_LSB = 0;
  localparam int unsigned TABLE_PENDING = 8;
  localparam int unsigned LOW_LSB = 0;
  localparam int unsigned HIGH_LSB = 16;

  // Interrupt bits
  localparam int unsigned IRQ_LOST = 0;
  localparam int unsigned IRQ_DONE = 1;
  localparam int unsigned IRQ_STALL = 2;
  localparam int unsigned IRQ_FRAME_ERROR = 3;
  localparam int unsigned IRQ_THROTTLE = 4;
  localparam int unsigned IRQ_HOT = 5;
  localparam int unsigned IRQ_W = 6;

  // Counter order, as at ADDR_COUNTERS
  localparam int unsigned COUNT_FRAMES_OK = 0;
  localparam int unsigned COUNT_CRC_ERRORS = 1;
  localparam int unsigned COUNT_LENGTH_ERRORS = 2;
  localparam int unsigned COUNT_HEADER_ERRORS = 3;
  localparam int unsigned COUNT_DUPLICATES = 4;
  localparam int unsigned COUNT_LATE_FRAMES = 5;
  localparam int unsigned COUNT_GAP_ROUNDS = 6;
  localparam int unsigned COUNT_TIMEOUT_ROUNDS = 7;
  localparam int unsigned COUNT_WINDOWS = 8;
  localparam int unsigned COUNT_GRANTS = 9;
  localparam int unsigned COUNT_STALL_CYCLES = 10;
  localparam int unsigned COUNT_FF_REQUESTS = 11;
  localparam int unsigned EVENT_COUNTERS = 12;
  localparam int unsigned COUNT_MARK_OVERFLOWS = 12;
  localparam int unsigned COUNTERS = 13;
  localparam int unsigned COUNT_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned COUNT_SLOTS = 1 << COUNT_INDEX_W;

  // Reset values
  localparam logic [DIST_W-1:0] RESET_DISTANCE = DIST_W'(MAX_DISTANCE);

  // Crossing
  logic                                       req_sync;
  logic                                       req_seen_r;
  logic                                       access;
  logic                                       ack_r;
  logic                                       ack_nxt;
  logic   [    APB_DATA_W-1:0]                rdata_r;
  logic   [    APB_DATA_W-1:0]                rdata_nxt;
  logic                                       error_r;
  logic                                       error_nxt;
  logic                                       core_ready_r;

  // Decode
  logic   [    APB_ADDR_W-1:0]                offset;
  logic   [    APB_DATA_W-1:0]                byte_mask;
  logic   [    APB_DATA_W-1:0]                write_image;
  logic                                       mapped;
  logic                                       writable;
  logic                                       refused;
  logic                                       error;
  logic                                       write_ok;
  logic   [    APB_DATA_W-1:0]                read_value;
  logic                                       counter_hit;
  logic   [ COUNT_INDEX_W-1:0]                counter_index;
  logic                                       clear_counters;
  logic                                       threshold_hit;
  logic   [    APB_DATA_W-1:0]                threshold_value;
  logic                                       table_hit;
  logic   [    APB_DATA_W-1:0]                table_value;
  logic                                       ctrl_refused;
  logic                                       ctrl_write;
  logic                                       apply;

  // Instance state
  logic                                       enable_r;
  logic                                       enable_nxt;
  logic                                       initializing_r;
  logic                                       started_r;
  logic                                       run;

  // Configuration
  logic   [        DIST_W-1:0]                distance_r;
  logic   [        DIST_W-1:0]                distance_nxt;
  basis_e                                     init_basis_r;
  basis_e                                     init_basis_nxt;
  logic                                       correlate_r;
  logic                                       correlate_nxt;

  // Calibration table copy
  logic                                       pending_r;
  logic                                       pending_nxt;

  // Status and interrupts
  logic                                       running;
  logic                                       done;
  logic                                       lost_seen_r;
  logic                                       done_seen_r;
  logic                                       stall_seen_r;
  logic                                       throttled_r;
  logic   [         IRQ_W-1:0]                irq_event;
  logic   [         IRQ_W-1:0]                irq_clear;
  logic   [         IRQ_W-1:0]                irq_status_r;
  logic   [         IRQ_W-1:0]                irq_status_nxt;
  logic   [         IRQ_W-1:0]                irq_enable_r;
  logic   [         IRQ_W-1:0]                irq_enable_nxt;
  logic                                       irq_r;

  // Counters
  logic   [EVENT_COUNTERS-1:0]                count_event;
  logic   [      COUNTERS-1:0][COUNTER_W-1:0] count;
  logic   [   COUNT_SLOTS-1:0][COUNTER_W-1:0] count_slots;

  function automatic logic distance_valid(input logic [DIST_W-1:0] distance);
    return distance >= DIST_W'(MIN_DISTANCE) && distance <= DIST_W'(MAX_DISTANCE) && distance[0];
  endfunction

  // Take each request once, on its rising edge
  // The synchronizer and the edge register reset to 1, so a request held high across a core
  // reset is ignored until it has been seen low.
  amb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_req),
      .o_q    (req_sync)
  );

  assign access = req_sync && !req_seen_r;

  // Pad the counters to a power of two, so the read index never runs past them
  assign count_slots = (COUNT_SLOTS * COUNTER_W)'(count);

  // Decode the address
  // Address, data, strobes and the write flag are read straight from the bridge registers without
  // a synchronizer. The bridge loads them on the i_pclk edge that raises the request and holds
  // them until the acknowledge has fallen. The access is taken once the request has passed its
  // two-stage synchronizer, so these paths must settle within two i_clk cycles.
  assign offset = {i_addr, WORD_ADDR_LSB'(0)};
  assign counter_hit = offset >= ADDR_COUNTERS &&
      offset < ADDR_COUNTERS + APB_ADDR_W'(COUNTERS * REG_STRIDE);
  assign counter_index = COUNT_INDEX_W'((offset - ADDR_COUNTERS) >> WORD_ADDR_LSB);

  always_comb begin
    for (int lane = 0; lane < APB_STRB_W; lane++) begin
      byte_mask[lane*BYTE_W+:BYTE_W] = {BYTE_W{i_strb[lane]}};
    end
  end

  // Merge the written bytes into the register as it reads, reserved bits stay zero
  assign write_image = (read_value & ~byte_mask) | (i_wdata & byte_mask);

  // Read the addressed register
  always_comb begin
    mapped     = 1'b1;
    writable   = 1'b0;
    read_value = '0;
    case (offset)
      ADDR_ID: begin
        read_value = ID_VALUE;
      end
      ADDR_CTRL: begin
        writable                = 1'b1;
        read_value[CTRL_ENABLE] = enable_r;
      end
      ADDR_CONFIG: begin
        writable                                = 1'b1;
        read_value[CONFIG_DISTANCE_LSB+:DIST_W] = distance_r;
        read_value[CONFIG_INIT_BASIS]           = init_basis_r;
        read_value[CONFIG_CORRELATE]            = correlate_r;
      end
      ADDR_STATUS: begin
        read_value[STATUS_ENABLED]                           = enable_r;
        read_value[STATUS_INITIALIZING]                      = initializing_r;
        read_value[STATUS_RUNNING]                           = running;
        read_value[STATUS_DONE]                              = done;
        read_value[STATUS_PATCH_LOST]                        = i_patch_lost;
        read_value[STATUS_STALL]                             = i_stall;
        read_value[STATUS_REASON_LSB+:$bits(stall_reason_e)] = i_stall_reason;
        read_value[STATUS_LEVEL_LSB+:THROTTLE_W]             = i_throttle_level;
      end
      ADDR_LOST_CAUSE: begin
        read_value[LOST_CAUSES-1:0] = i_lost_cause;
      end
      ADDR_QUEUE_DEPTH: begin
        read_value[LOW_LSB+:DEPTH_W]  = i_depth;
        read_value[HIGH_LSB+:DEPTH_W] = i_peak_depth;
      end
      ADDR_COMMIT_ROUND: begin
        read_value = i_commit_any ? i_commit_round : '1;
      end
      ADDR_FINAL_OUTCOME: begin
        read_value[FINAL_VALID]   = i_final_valid;
        read_value[FINAL_BASIS]   = i_final_basis;
        read_value[FINAL_OUTCOME] = i_final_outcome;
        read_value[FINAL_RAW]     = i_final_raw;
      end
      ADDR_DECODE_TIME: begin
        read_value[LOW_LSB+:CYCLE_W]  = i_avg_decode;
        read_value[HIGH_LSB+:CYCLE_W] = i_max_decode;
      end
      ADDR_TABLE_STATUS: begin
        read_value[TABLE_GENERATION_LSB+:GEN_W] = i_table_generation;
        read_value[TABLE_PENDING]               = pending_r;
      end
      ADDR_IRQ_STATUS: begin
        writable              = 1'b1;
        read_value[IRQ_W-1:0] = irq_status_r;
      end
      ADDR_IRQ_ENABLE: begin
        writable              = 1'b1;
        read_value[IRQ_W-1:0] = irq_enable_r;
      end
      default: begin
        mapped   = counter_hit || threshold_hit || table_hit;
        writable = threshold_hit || table_hit;
        if (counter_hit) begin
          read_value = count_slots[counter_index];
        end
        if (threshold_hit) begin
          read_value = threshold_value;
        end
        if (table_hit) begin
          read_value = table_value;
        end
      end
    endcase
  end

  // Refuse what the register map forbids
  always_comb begin
    refused = 1'b0;
    if (i_write && offset == ADDR_CONFIG) begin
      refused = enable_r || (i_strb[CONFIG_DISTANCE_LSB/BYTE_W] &&
                             !distance_valid(i_wdata[CONFIG_DISTANCE_LSB+:DIST_W]));
    end
    if (i_write && offset == ADDR_CTRL) begin
      refused = ctrl_refused;
    end
    if (i_write && table_hit) begin
      refused = pending_r;
    end
  end

  // Decode APPLY apart from the general error logic, because while disabled it reaches the
  // table copy in the same cycle
  assign ctrl_refused = i_strb[CTRL_ENABLE/BYTE_W] && i_wdata[CTRL_ENABLE] && initializing_r;
  assign ctrl_write   = access && i_write && offset == ADDR_CTRL && !ctrl_refused;
  assign apply        = ctrl_write && i_strb[CTRL_APPLY/BYTE_W] && i_wdata[CTRL_APPLY];

  assign error        = !mapped || (i_write && !writable) || refused;
  assign write_ok     = access && i_write && !error;

  // Write the configuration
  always_comb begin
    enable_nxt     = enable_r;
    distance_nxt   = distance_r;
    init_basis_nxt = init_basis_r;
    correlate_nxt  = correlate_r;
    irq_enable_nxt = irq_enable_r;
    irq_clear      = '0;
    clear_counters = 1'b0;

    if (write_ok) begin
      case (offset)
        ADDR_CTRL: begin
          enable_nxt     = write_image[CTRL_ENABLE];
          clear_counters = write_image[CTRL_CLEAR_COUNTERS];
        end
        ADDR_CONFIG: begin
          distance_nxt   = write_image[CONFIG_DISTANCE_LSB+:DIST_W];
          init_basis_nxt = basis_e'(write_image[CONFIG_INIT_BASIS]);
          correlate_nxt  = write_image[CONFIG_CORRELATE];
        end
        ADDR_IRQ_STATUS: begin
          irq_clear = IRQ_W'(i_wdata & byte_mask);
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable_nxt = write_image[IRQ_W-1:0];
        end
        default: ;
      endcase
    end
  end

  // Hold the timing, limit and threshold registers
  amb_regs_thresholds u_thresholds (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_offset             (offset),
      .i_write              (write_ok),
      .i_wdata              (i_wdata),
      .i_byte_mask          (byte_mask),
      .o_hit                (threshold_hit),
      .o_read_value         (threshold_value),
      .o_round_period       (o_round_period),
      .o_round_timeout      (o_round_timeout),
      .o_start_timeout      (o_start_timeout),
      .o_link_limit         (o_link_limit),
      .o_window_budget      (o_window_budget),
      .o_cluster_cap        (o_cluster_cap),
      .o_hot_threshold      (o_hot_threshold),
      .o_stall_depth_rise   (o_stall_depth_rise),
      .o_stall_depth_release(o_stall_depth_release),
      .o_stall_time         (o_stall_time),
      .o_throttle_rise      (o_throttle_rise),
      .o_throttle_release   (o_throttle_release),
      .o_grant_spacing      (o_grant_spacing),
      .o_rate_hyst          (o_rate_hyst),
      .o_avg_shift          (o_avg_shift)
  );

  // Hold the shadow calibration table
  amb_regs_table u_table (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_offset    (offset),
      .i_write     (write_ok),
      .i_wdata     (i_wdata),
      .i_byte_mask (byte_mask),
      .o_hit       (table_hit),
      .o_read_value(table_value),
      .o_shadow    (o_shadow)
  );

  // Mark a copy pending until the active table takes it. An APPLY while disabled is offered to
  // the copy in its own cycle, so a write that sets ENABLE and APPLY together starts with the new
  // table.
  always_comb begin
    pending_nxt = pending_r;
    if (apply) begin
      pending_nxt = 1'b1;
    end
    if (i_table_copy) begin
      pending_nxt = 1'b0;
    end
  end

  // Answer the bridge and hold the answer until the request falls
  always_comb begin
    ack_nxt   = ack_r && req_sync;
    rdata_nxt = rdata_r;
    error_nxt = error_r;
    if (access) begin
      ack_nxt   = 1'b1;
      error_nxt = error;
      rdata_nxt = (error || i_write) ? '0 : read_value;
    end
  end

  // Derive the instance state
  assign run     = enable_r && !initializing_r && !i_patch_lost;
  assign running = enable_r && !i_done && !i_patch_lost;
  assign done    = enable_r && i_done;

  // Raise and clear interrupts, events win
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_LOST] = i_patch_lost && !lost_seen_r;
    irq_event[IRQ_DONE] = done && !done_seen_r;
    irq_event[IRQ_STALL] = i_stall && !stall_seen_r && enable_r;
    irq_event[IRQ_FRAME_ERROR] = i_count_crc_errors || i_count_length_errors ||
        i_count_header_errors;
    irq_event[IRQ_THROTTLE] = i_throttle_level != '0 && !throttled_r;
    irq_event[IRQ_HOT] = i_irq_hot;
    irq_status_nxt = (irq_status_r & ~irq_clear) | irq_event;
  end

  // Keep the response through a core reset, because the bridge can already have seen the
  // acknowledge of an access that the core performed just before the reset
  always_ff @(posedge i_clk) begin
    rdata_r <= rdata_nxt;
    error_r <= error_nxt;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_seen_r     <= 1'b1;
      ack_r          <= 1'b0;
      core_ready_r   <= 1'b0;
      enable_r       <= 1'b0;
      initializing_r <= 1'b1;
      started_r      <= 1'b0;
      distance_r     <= RESET_DISTANCE;
      init_basis_r   <= BASIS_Z;
      correlate_r    <= 1'b0;
      lost_seen_r    <= 1'b0;
      done_seen_r    <= 1'b0;
      stall_seen_r   <= 1'b1;
      throttled_r    <= 1'b0;
      irq_status_r   <= '0;
      irq_enable_r   <= '0;
      irq_r          <= 1'b0;
      pending_r      <= 1'b0;
    end else begin
      req_seen_r     <= req_sync;
      ack_r          <= ack_nxt;
      core_ready_r   <= 1'b1;
      enable_r       <= enable_nxt;
      initializing_r <= !(&i_init_done);
      started_r      <= enable_r && (started_r || run);
      distance_r     <= distance_nxt;
      init_basis_r   <= init_basis_nxt;
      correlate_r    <= correlate_nxt;
      lost_seen_r    <= i_patch_lost;
      done_seen_r    <= done;
      stall_seen_r   <= i_stall;
      throttled_r    <= i_throttle_level != '0;
      irq_status_r   <= irq_status_nxt;
      irq_enable_r   <= irq_enable_nxt;
      irq_r          <= |(irq_status_r & irq_enable_r);
      pending_r      <= pending_nxt;
    end
  end

  // Count events
  always_comb begin
    count_event                       = '0;
    count_event[COUNT_FRAMES_OK]      = i_count_frames_ok;
    count_event[COUNT_CRC_ERRORS]     = i_count_crc_errors;
    count_event[COUNT_LENGTH_ERRORS]  = i_count_length_errors;
    count_event[COUNT_HEADER_ERRORS]  = i_count_header_errors;
    count_event[COUNT_DUPLICATES]     = i_count_duplicates;
    count_event[COUNT_LATE_FRAMES]    = i_count_late_frames;
    count_event[COUNT_GAP_ROUNDS]     = i_count_gap_rounds;
    count_event[COUNT_TIMEOUT_ROUNDS] = i_count_timeout_rounds;
    count_event[COUNT_WINDOWS]        = i_count_windows;
    count_event[COUNT_GRANTS]         = i_count_grants;
    count_event[COUNT_STALL_CYCLES]   = i_stall && enable_r;
    count_event[COUNT_FF_REQUESTS]    = i_count_ff_requests;
  end

  for (genvar index = 0; index < EVENT_COUNTERS; index++) begin : g_counter
    amb_regs_counter #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_clear(clear_counters),
        .i_event(count_event[index]),
        .o_count(count[index])
    );
  end

  // Count both types of one commit in one cycle
  amb_regs_counter #(
      .WIDTH (COUNTER_W),
      .EVENTS(STAB_TYPES)
  ) u_mark_overflows (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear_counters),
      .i_event(i_count_mark_overflows),
      .o_count(count[COUNT_MARK_OVERFLOWS])
  );

  assign o_ack           = ack_r;
  assign o_rdata         = rdata_r;
  assign o_error         = error_r;
  assign o_core_ready    = core_ready_r;
  assign o_irq           = irq_r;
  assign o_enable        = enable_r;
  assign o_run           = run;
  assign o_start         = run && !started_r;
  assign o_initializing  = initializing_r;
  assign o_distance      = distance_r;
  assign o_init_basis    = init_basis_r;
  assign o_correlate     = correlate_r;
  assign o_config_write  = write_ok && offset == ADDR_CONFIG;
  assign o_table_pending = pending_r || (apply && !enable_r);

  // Assertions
`ifndef SYNTHESIS
  a_ack_held_until_request_falls :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && req_sync |=> ack_r)
  else $error("acknowledge fell while the request was high");

  a_answer_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && $past(
      ack_r
  ) |-> $stable(
      rdata_r
  ) && $stable(
      error_r
  ))
  else $error("read data or error changed while acknowledged");

  a_one_access_per_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) access |=> !access)
  else $error("two accesses for one request");

  a_no_enable_while_initializing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) initializing_r && !enable_r |=> !enable_r)
  else $error("enabled during the initialization pass");

  a_config_locked_while_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) enable_r |=> $stable(
      distance_r
  ) && $stable(
      init_basis_r
  ) && $stable(
      correlate_r
  ))
  else $error("configuration changed while enabled");

  a_shadow_locked_while_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |=> $stable(o_shadow))
  else $error("shadow table changed while a copy was pending");

  a_copy_only_when_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_table_copy |-> o_table_pending)
  else $error("table copy without a pending request");

  a_distance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) distance_valid(distance_r))
  else $error("distance %0d held", distance_r);
`endif

endmodule
