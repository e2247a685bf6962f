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
    input  logic                                                    i_count_ff_requests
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
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUND_PERIOD = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_ROUND_TIMEOUT = 12'h024;
  localparam logic [APB_ADDR_W-1:0] ADDR_START_TIMEOUT = 12'h028;
  localparam logic [APB_ADDR_W-1:0] ADDR_LINK_LIMIT = 12'h02C;
  localparam logic [APB_ADDR_W-1:0] ADDR_WINDOW_BUDGET = 12'h030;
  localparam logic [APB_ADDR_W-1:0] ADDR_CLUSTER_CAP = 12'h034;
  localparam logic [APB_ADDR_W-1:0] ADDR_HOT_THRESHOLD = 12'h038;
  localparam logic [APB_ADDR_W-1:0] ADDR_STALL_DEPTH = 12'h03C;
  localparam logic [APB_ADDR_W-1:0] ADDR_STALL_TIME = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_THROTTLE_1 = 12'h044;
  localparam logic [APB_ADDR_W-1:0] ADDR_GRANT_SPACING_1 = 12'h054;
  localparam logic [APB_ADDR_W-1:0] ADDR_RATE = 12'h064;
  localparam logic [APB_ADDR_W-1:0] ADDR_DECODE_TIME = 12'h068;
  localparam logic [APB_ADDR_W-1:0] ADDR_COUNTERS = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h0C0;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h0C4;
  localparam int unsigned REG_STRIDE = APB_DATA_W / BYTE_W;

  // Field positions
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_CLEAR_COUNTERS = 1;
  localparam int unsigned CONFIG_DISTANCE_LSB = 0;
  localparam int unsigned CONFIG_INIT_BASIS = 4;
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
  localparam int unsigned LOW_LSB = 0;
  localparam int unsigned HIGH_LSB = 16;
  localparam int unsigned RISE_LSB = LOW_LSB;
  localparam int unsigned RELEASE_LSB = HIGH_LSB;
  localparam int unsigned RATE_HYST_LSB = LOW_LSB;
  localparam int unsigned AVG_SHIFT_LSB = HIGH_LSB;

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
  localparam int unsigned COUNTERS = 12;
  localparam int unsigned COUNT_INDEX_W = $clog2(COUNTERS);
  localparam int unsigned COUNT_SLOTS = 1 << COUNT_INDEX_W;

  // Reset values
  localparam logic [DIST_W-1:0] RESET_DISTANCE = DIST_W'(MAX_DISTANCE);
  localparam logic [CYCLE_W-1:0] RESET_ROUND_PERIOD = 16'd80;
  localparam logic [CYCLE_W-1:0] RESET_ROUND_TIMEOUT = 16'd240;
  localparam logic [START_TIMEOUT_W-1:0] RESET_START_TIMEOUT = 32'd80000;
  localparam logic [LINK_LIMIT_W-1:0] RESET_LINK_LIMIT = 8'd8;
  localparam logic [CYCLE_W-1:0] RESET_WINDOW_BUDGET = 16'd12000;
  localparam logic [CLUSTER_CAP_W-1:0] RESET_CLUSTER_CAP = 11'd1408;
  localparam logic [HOT_THRESHOLD_W-1:0] RESET_HOT_THRESHOLD = 9'd128;
  localparam logic [DEPTH_W-1:0] RESET_STALL_DEPTH_RISE = 9'd224;
  localparam logic [DEPTH_W-1:0] RESET_STALL_DEPTH_RELEASE = 9'd160;
  localparam logic [CYCLE_W-1:0] RESET_STALL_TIME = 16'd8000;
  localparam logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] RESET_THROTTLE_RISE = {
    9'd160, 9'd128, 9'd96, 9'd64
  };
  localparam logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] RESET_THROTTLE_RELEASE = {
    9'd144, 9'd112, 9'd80, 9'd48
  };
  localparam logic [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] RESET_GRANT_SPACING = {
    16'd640, 16'd320, 16'd160, 16'd80
  };
  localparam logic [CYCLE_W-1:0] RESET_RATE_HYST = 16'd80;
  localparam logic [AVG_SHIFT_W-1:0] RESET_AVG_SHIFT = 3'd3;

  // Crossing
  logic                                        req_sync;
  logic                                        req_seen_r;
  logic                                        access;
  logic                                        ack_r;
  logic                                        ack_nxt;
  logic   [     APB_DATA_W-1:0]                rdata_r;
  logic   [     APB_DATA_W-1:0]                rdata_nxt;
  logic                                        error_r;
  logic                                        error_nxt;
  logic                                        core_ready_r;

  // Decode
  logic   [     APB_ADDR_W-1:0]                offset;
  logic   [     APB_DATA_W-1:0]                byte_mask;
  logic   [     APB_DATA_W-1:0]                write_image;
  logic                                        mapped;
  logic                                        writable;
  logic                                        refused;
  logic                                        error;
  logic                                        write_ok;
  logic   [     APB_DATA_W-1:0]                read_value;
  logic                                        counter_hit;
  logic   [  COUNT_INDEX_W-1:0]                counter_index;
  logic                                        clear_counters;

  // Instance state
  logic                                        enable_r;
  logic                                        enable_nxt;
  logic                                        initializing_r;
  logic                                        started_r;
  logic                                        run;

  // Configuration
  logic   [         DIST_W-1:0]                distance_r;
  logic   [         DIST_W-1:0]                distance_nxt;
  basis_e                                      init_basis_r;
  basis_e                                      init_basis_nxt;
  logic   [        CYCLE_W-1:0]                round_period_r;
  logic   [        CYCLE_W-1:0]                round_period_nxt;
  logic   [        CYCLE_W-1:0]                round_timeout_r;
  logic   [        CYCLE_W-1:0]                round_timeout_nxt;
  logic   [START_TIMEOUT_W-1:0]                start_timeout_r;
  logic   [START_TIMEOUT_W-1:0]                start_timeout_nxt;
  logic   [   LINK_LIMIT_W-1:0]                link_limit_r;
  logic   [   LINK_LIMIT_W-1:0]                link_limit_nxt;
  logic   [        CYCLE_W-1:0]                window_budget_r;
  logic   [        CYCLE_W-1:0]                window_budget_nxt;
  logic   [  CLUSTER_CAP_W-1:0]                cluster_cap_r;
  logic   [  CLUSTER_CAP_W-1:0]                cluster_cap_nxt;
  logic   [HOT_THRESHOLD_W-1:0]                hot_threshold_r;
  logic   [HOT_THRESHOLD_W-1:0]                hot_threshold_nxt;
  logic   [        DEPTH_W-1:0]                stall_depth_rise_r;
  logic   [        DEPTH_W-1:0]                stall_depth_rise_nxt;
  logic   [        DEPTH_W-1:0]                stall_depth_release_r;
  logic   [        DEPTH_W-1:0]                stall_depth_release_nxt;
  logic   [        CYCLE_W-1:0]                stall_time_r;
  logic   [        CYCLE_W-1:0]                stall_time_nxt;
  logic   [THROTTLE_LEVELS-1:0][  DEPTH_W-1:0] throttle_rise_r;
  logic   [THROTTLE_LEVELS-1:0][  DEPTH_W-1:0] throttle_rise_nxt;
  logic   [THROTTLE_LEVELS-1:0][  DEPTH_W-1:0] throttle_release_r;
  logic   [THROTTLE_LEVELS-1:0][  DEPTH_W-1:0] throttle_release_nxt;
  logic   [THROTTLE_LEVELS-1:0][  CYCLE_W-1:0] grant_spacing_r;
  logic   [THROTTLE_LEVELS-1:0][  CYCLE_W-1:0] grant_spacing_nxt;
  logic   [        CYCLE_W-1:0]                rate_hyst_r;
  logic   [        CYCLE_W-1:0]                rate_hyst_nxt;
  logic   [    AVG_SHIFT_W-1:0]                avg_shift_r;
  logic   [    AVG_SHIFT_W-1:0]                avg_shift_nxt;

  // Status and interrupts
  logic                                        running;
  logic                                        done;
  logic                                        lost_seen_r;
  logic                                        done_seen_r;
  logic                                        stall_seen_r;
  logic                                        throttled_r;
  logic   [          IRQ_W-1:0]                irq_event;
  logic   [          IRQ_W-1:0]                irq_clear;
  logic   [          IRQ_W-1:0]                irq_status_r;
  logic   [          IRQ_W-1:0]                irq_status_nxt;
  logic   [          IRQ_W-1:0]                irq_enable_r;
  logic   [          IRQ_W-1:0]                irq_enable_nxt;
  logic                                        irq_r;

  // Counters
  logic   [       COUNTERS-1:0]                count_event;
  logic   [       COUNTERS-1:0][COUNTER_W-1:0] count;
  logic   [    COUNT_SLOTS-1:0][COUNTER_W-1:0] count_slots;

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
  // Address, data and strobes are read straight from the bridge registers without a
  // synchronizer. The bridge loads them before it raises the request and holds them until the
  // acknowledge has fallen, so they are stable whenever an access is taken.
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
      ADDR_ROUND_PERIOD: begin
        writable                = 1'b1;
        read_value[CYCLE_W-1:0] = round_period_r;
      end
      ADDR_ROUND_TIMEOUT: begin
        writable                = 1'b1;
        read_value[CYCLE_W-1:0] = round_timeout_r;
      end
      ADDR_START_TIMEOUT: begin
        writable   = 1'b1;
        read_value = start_timeout_r;
      end
      ADDR_LINK_LIMIT: begin
        writable                     = 1'b1;
        read_value[LINK_LIMIT_W-1:0] = link_limit_r;
      end
      ADDR_WINDOW_BUDGET: begin
        writable                = 1'b1;
        read_value[CYCLE_W-1:0] = window_budget_r;
      end
      ADDR_CLUSTER_CAP: begin
        writable                      = 1'b1;
        read_value[CLUSTER_CAP_W-1:0] = cluster_cap_r;
      end
      ADDR_HOT_THRESHOLD: begin
        writable                        = 1'b1;
        read_value[HOT_THRESHOLD_W-1:0] = hot_threshold_r;
      end
      ADDR_STALL_DEPTH: begin
        writable                         = 1'b1;
        read_value[RISE_LSB+:DEPTH_W]    = stall_depth_rise_r;
        read_value[RELEASE_LSB+:DEPTH_W] = stall_depth_release_r;
      end
      ADDR_STALL_TIME: begin
        writable                = 1'b1;
        read_value[CYCLE_W-1:0] = stall_time_r;
      end
      ADDR_RATE: begin
        writable                               = 1'b1;
        read_value[RATE_HYST_LSB+:CYCLE_W]     = rate_hyst_r;
        read_value[AVG_SHIFT_LSB+:AVG_SHIFT_W] = avg_shift_r;
      end
      ADDR_DECODE_TIME: begin
        read_value[LOW_LSB+:CYCLE_W]  = i_avg_decode;
        read_value[HIGH_LSB+:CYCLE_W] = i_max_decode;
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
        mapped = counter_hit;
        if (counter_hit) begin
          read_value = count_slots[counter_index];
        end
        for (int level = 0; level < THROTTLE_LEVELS; level++) begin
          if (offset == ADDR_THROTTLE_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
            mapped                           = 1'b1;
            writable                         = 1'b1;
            read_value                       = '0;
            read_value[RISE_LSB+:DEPTH_W]    = throttle_rise_r[level];
            read_value[RELEASE_LSB+:DEPTH_W] = throttle_release_r[level];
          end
          if (offset == ADDR_GRANT_SPACING_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
            mapped                  = 1'b1;
            writable                = 1'b1;
            read_value              = '0;
            read_value[CYCLE_W-1:0] = grant_spacing_r[level];
          end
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
      refused = i_strb[CTRL_ENABLE/BYTE_W] && i_wdata[CTRL_ENABLE] && initializing_r;
    end
  end

  assign error    = !mapped || (i_write && !writable) || refused;
  assign write_ok = access && i_write && !error;

  // Write the configuration
  always_comb begin
    enable_nxt              = enable_r;
    distance_nxt            = distance_r;
    init_basis_nxt          = init_basis_r;
    round_period_nxt        = round_period_r;
    round_timeout_nxt       = round_timeout_r;
    start_timeout_nxt       = start_timeout_r;
    link_limit_nxt          = link_limit_r;
    window_budget_nxt       = window_budget_r;
    cluster_cap_nxt         = cluster_cap_r;
    hot_threshold_nxt       = hot_threshold_r;
    stall_depth_rise_nxt    = stall_depth_rise_r;
    stall_depth_release_nxt = stall_depth_release_r;
    stall_time_nxt          = stall_time_r;
    throttle_rise_nxt       = throttle_rise_r;
    throttle_release_nxt    = throttle_release_r;
    grant_spacing_nxt       = grant_spacing_r;
    rate_hyst_nxt           = rate_hyst_r;
    avg_shift_nxt           = avg_shift_r;
    irq_enable_nxt          = irq_enable_r;
    irq_clear               = '0;
    clear_counters          = 1'b0;

    if (write_ok) begin
      case (offset)
        ADDR_CTRL: begin
          enable_nxt     = write_image[CTRL_ENABLE];
          clear_counters = write_image[CTRL_CLEAR_COUNTERS];
        end
        ADDR_CONFIG: begin
          distance_nxt   = write_image[CONFIG_DISTANCE_LSB+:DIST_W];
          init_basis_nxt = basis_e'(write_image[CONFIG_INIT_BASIS]);
        end
        ADDR_ROUND_PERIOD: begin
          round_period_nxt = write_image[LOW_LSB+:CYCLE_W];
        end
        ADDR_ROUND_TIMEOUT: begin
          round_timeout_nxt = write_image[LOW_LSB+:CYCLE_W];
        end
        ADDR_START_TIMEOUT: begin
          start_timeout_nxt = write_image;
        end
        ADDR_LINK_LIMIT: begin
          link_limit_nxt = write_image[LOW_LSB+:LINK_LIMIT_W];
        end
        ADDR_WINDOW_BUDGET: begin
          window_budget_nxt = write_image[LOW_LSB+:CYCLE_W];
        end
        ADDR_CLUSTER_CAP: begin
          cluster_cap_nxt = write_image[LOW_LSB+:CLUSTER_CAP_W];
        end
        ADDR_HOT_THRESHOLD: begin
          hot_threshold_nxt = write_image[LOW_LSB+:HOT_THRESHOLD_W];
        end
        ADDR_STALL_DEPTH: begin
          stall_depth_rise_nxt    = write_image[RISE_LSB+:DEPTH_W];
          stall_depth_release_nxt = write_image[RELEASE_LSB+:DEPTH_W];
        end
        ADDR_STALL_TIME: begin
          stall_time_nxt = write_image[LOW_LSB+:CYCLE_W];
        end
        ADDR_RATE: begin
          rate_hyst_nxt = write_image[RATE_HYST_LSB+:CYCLE_W];
          avg_shift_nxt = write_image[AVG_SHIFT_LSB+:AVG_SHIFT_W];
        end
        ADDR_IRQ_STATUS: begin
          irq_clear = IRQ_W'(i_wdata & byte_mask);
        end
        ADDR_IRQ_ENABLE: begin
          irq_enable_nxt = write_image[IRQ_W-1:0];
        end
        default: begin
          for (int level = 0; level < THROTTLE_LEVELS; level++) begin
            if (offset == ADDR_THROTTLE_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
              throttle_rise_nxt[level]    = write_image[RISE_LSB+:DEPTH_W];
              throttle_release_nxt[level] = write_image[RELEASE_LSB+:DEPTH_W];
            end
            if (offset == ADDR_GRANT_SPACING_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
              grant_spacing_nxt[level] = write_image[LOW_LSB+:CYCLE_W];
            end
          end
        end
      endcase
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
      req_seen_r            <= 1'b1;
      ack_r                 <= 1'b0;
      core_ready_r          <= 1'b0;
      enable_r              <= 1'b0;
      initializing_r        <= 1'b1;
      started_r             <= 1'b0;
      distance_r            <= RESET_DISTANCE;
      init_basis_r          <= BASIS_Z;
      round_period_r        <= RESET_ROUND_PERIOD;
      round_timeout_r       <= RESET_ROUND_TIMEOUT;
      start_timeout_r       <= RESET_START_TIMEOUT;
      link_limit_r          <= RESET_LINK_LIMIT;
      window_budget_r       <= RESET_WINDOW_BUDGET;
      cluster_cap_r         <= RESET_CLUSTER_CAP;
      hot_threshold_r       <= RESET_HOT_THRESHOLD;
      stall_depth_rise_r    <= RESET_STALL_DEPTH_RISE;
      stall_depth_release_r <= RESET_STALL_DEPTH_RELEASE;
      stall_time_r          <= RESET_STALL_TIME;
      throttle_rise_r       <= RESET_THROTTLE_RISE;
      throttle_release_r    <= RESET_THROTTLE_RELEASE;
      grant_spacing_r       <= RESET_GRANT_SPACING;
      rate_hyst_r           <= RESET_RATE_HYST;
      avg_shift_r           <= RESET_AVG_SHIFT;
      lost_seen_r           <= 1'b0;
      done_seen_r           <= 1'b0;
      stall_seen_r          <= 1'b1;
      throttled_r           <= 1'b0;
      irq_status_r          <= '0;
      irq_enable_r          <= '0;
      irq_r                 <= 1'b0;
    end else begin
      req_seen_r            <= req_sync;
      ack_r                 <= ack_nxt;
      core_ready_r          <= 1'b1;
      enable_r              <= enable_nxt;
      initializing_r        <= !(&i_init_done);
      started_r             <= enable_r && (started_r || run);
      distance_r            <= distance_nxt;
      init_basis_r          <= init_basis_nxt;
      round_period_r        <= round_period_nxt;
      round_timeout_r       <= round_timeout_nxt;
      start_timeout_r       <= start_timeout_nxt;
      link_limit_r          <= link_limit_nxt;
      window_budget_r       <= window_budget_nxt;
      cluster_cap_r         <= cluster_cap_nxt;
      hot_threshold_r       <= hot_threshold_nxt;
      stall_depth_rise_r    <= stall_depth_rise_nxt;
      stall_depth_release_r <= stall_depth_release_nxt;
      stall_time_r          <= stall_time_nxt;
      throttle_rise_r       <= throttle_rise_nxt;
      throttle_release_r    <= throttle_release_nxt;
      grant_spacing_r       <= grant_spacing_nxt;
      rate_hyst_r           <= rate_hyst_nxt;
      avg_shift_r           <= avg_shift_nxt;
      lost_seen_r           <= i_patch_lost;
      done_seen_r           <= done;
      stall_seen_r          <= i_stall;
      throttled_r           <= i_throttle_level != '0;
      irq_status_r          <= irq_status_nxt;
      irq_enable_r          <= irq_enable_nxt;
      irq_r                 <= |(irq_status_r & irq_enable_r);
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

  for (genvar index = 0; index < COUNTERS; index++) begin : g_counter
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

  assign o_ack                 = ack_r;
  assign o_rdata               = rdata_r;
  assign o_error               = error_r;
  assign o_core_ready          = core_ready_r;
  assign o_irq                 = irq_r;
  assign o_enable              = enable_r;
  assign o_run                 = run;
  assign o_start               = run && !started_r;
  assign o_initializing        = initializing_r;
  assign o_distance            = distance_r;
  assign o_init_basis          = init_basis_r;
  assign o_round_period        = round_period_r;
  assign o_round_timeout       = round_timeout_r;
  assign o_start_timeout       = start_timeout_r;
  assign o_link_limit          = link_limit_r;
  assign o_window_budget       = window_budget_r;
  assign o_cluster_cap         = cluster_cap_r;
  assign o_hot_threshold       = hot_threshold_r;
  assign o_stall_depth_rise    = stall_depth_rise_r;
  assign o_stall_depth_release = stall_depth_release_r;
  assign o_stall_time          = stall_time_r;
  assign o_throttle_rise       = throttle_rise_r;
  assign o_throttle_release    = throttle_release_r;
  assign o_grant_spacing       = grant_spacing_r;
  assign o_rate_hyst           = rate_hyst_r;
  assign o_avg_shift           = avg_shift_r;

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
  ))
  else $error("configuration changed while enabled");

  a_distance_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) distance_valid(distance_r))
  else $error("distance %0d held", distance_r);
`endif

endmodule
