// Timing, limit and threshold registers

module amb_regs_thresholds
  import amb_pkg::*;
#(
    localparam int unsigned START_TIMEOUT_W = 32,
    localparam int unsigned LINK_LIMIT_W    = 8,
    localparam int unsigned CLUSTER_CAP_W   = NODE_W,
    localparam int unsigned HOT_THRESHOLD_W = 9
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic [     APB_ADDR_W-1:0]              i_offset,
    input  logic                                    i_write,
    input  logic [     APB_DATA_W-1:0]              i_wdata,
    input  logic [     APB_DATA_W-1:0]              i_byte_mask,
    output logic                                    o_hit,
    output logic [     APB_DATA_W-1:0]              o_read_value,
    output logic [        CYCLE_W-1:0]              o_round_period,
    output logic [        CYCLE_W-1:0]              o_round_timeout,
    output logic [START_TIMEOUT_W-1:0]              o_start_timeout,
    output logic [   LINK_LIMIT_W-1:0]              o_link_limit,
    output logic [        CYCLE_W-1:0]              o_window_budget,
    output logic [  CLUSTER_CAP_W-1:0]              o_cluster_cap,
    output logic [HOT_THRESHOLD_W-1:0]              o_hot_threshold,
    output logic [        DEPTH_W-1:0]              o_stall_depth_rise,
    output logic [        DEPTH_W-1:0]              o_stall_depth_release,
    output logic [        CYCLE_W-1:0]              o_stall_time,
    output logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] o_throttle_rise,
    output logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] o_throttle_release,
    output logic [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] o_grant_spacing,
    output logic [        CYCLE_W-1:0]              o_rate_hyst,
    output logic [    AVG_SHIFT_W-1:0]              o_avg_shift
);

  localparam int unsigned BYTE_W = 8;
  localparam int unsigned REG_STRIDE = APB_DATA_W / BYTE_W;

  // Register offsets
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

  // Field positions
  localparam int unsigned LOW_LSB = 0;
  localparam int unsigned HIGH_LSB = 16;
  localparam int unsigned RISE_LSB = LOW_LSB;
  localparam int unsigned RELEASE_LSB = HIGH_LSB;
  localparam int unsigned RATE_HYST_LSB = LOW_LSB;
  localparam int unsigned AVG_SHIFT_LSB = HIGH_LSB;

  // Reset values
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

  logic [        CYCLE_W-1:0]              round_period_r;
  logic [        CYCLE_W-1:0]              round_period_nxt;
  logic [        CYCLE_W-1:0]              round_timeout_r;
  logic [        CYCLE_W-1:0]              round_timeout_nxt;
  logic [START_TIMEOUT_W-1:0]              start_timeout_r;
  logic [START_TIMEOUT_W-1:0]              start_timeout_nxt;
  logic [   LINK_LIMIT_W-1:0]              link_limit_r;
  logic [   LINK_LIMIT_W-1:0]              link_limit_nxt;
  logic [        CYCLE_W-1:0]              window_budget_r;
  logic [        CYCLE_W-1:0]              window_budget_nxt;
  logic [  CLUSTER_CAP_W-1:0]              cluster_cap_r;
  logic [  CLUSTER_CAP_W-1:0]              cluster_cap_nxt;
  logic [     APB_DATA_W-1:0]              write_image;
  logic [HOT_THRESHOLD_W-1:0]              hot_threshold_r;
  logic [HOT_THRESHOLD_W-1:0]              hot_threshold_nxt;
  logic [        DEPTH_W-1:0]              stall_depth_rise_r;
  logic [        DEPTH_W-1:0]              stall_depth_rise_nxt;
  logic [        DEPTH_W-1:0]              stall_depth_release_r;
  logic [        DEPTH_W-1:0]              stall_depth_release_nxt;
  logic [        CYCLE_W-1:0]              stall_time_r;
  logic [        CYCLE_W-1:0]              stall_time_nxt;
  logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_rise_r;
  logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_rise_nxt;
  logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_release_r;
  logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] throttle_release_nxt;
  logic [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] grant_spacing_r;
  logic [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] grant_spacing_nxt;
  logic [        CYCLE_W-1:0]              rate_hyst_r;
  logic [        CYCLE_W-1:0]              rate_hyst_nxt;
  logic [    AVG_SHIFT_W-1:0]              avg_shift_r;
  logic [    AVG_SHIFT_W-1:0]              avg_shift_nxt;

  // Read the addressed register
  always_comb begin
    o_hit        = 1'b1;
    o_read_value = '0;
    case (i_offset)
      ADDR_ROUND_PERIOD:  o_read_value[CYCLE_W-1:0] = round_period_r;
      ADDR_ROUND_TIMEOUT: o_read_value[CYCLE_W-1:0] = round_timeout_r;
      ADDR_START_TIMEOUT: o_read_value = start_timeout_r;
      ADDR_LINK_LIMIT:    o_read_value[LINK_LIMIT_W-1:0] = link_limit_r;
      ADDR_WINDOW_BUDGET: o_read_value[CYCLE_W-1:0] = window_budget_r;
      ADDR_CLUSTER_CAP:   o_read_value[CLUSTER_CAP_W-1:0] = cluster_cap_r;
      ADDR_HOT_THRESHOLD: o_read_value[HOT_THRESHOLD_W-1:0] = hot_threshold_r;
      ADDR_STALL_DEPTH: begin
        o_read_value[RISE_LSB+:DEPTH_W]    = stall_depth_rise_r;
        o_read_value[RELEASE_LSB+:DEPTH_W] = stall_depth_release_r;
      end
      ADDR_STALL_TIME:    o_read_value[CYCLE_W-1:0] = stall_time_r;
      ADDR_RATE: begin
        o_read_value[RATE_HYST_LSB+:CYCLE_W]     = rate_hyst_r;
        o_read_value[AVG_SHIFT_LSB+:AVG_SHIFT_W] = avg_shift_r;
      end
      default: begin
        o_hit = 1'b0;
        for (int level = 0; level < THROTTLE_LEVELS; level++) begin
          if (i_offset == ADDR_THROTTLE_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
            o_hit                              = 1'b1;
            o_read_value[RISE_LSB+:DEPTH_W]    = throttle_rise_r[level];
            o_read_value[RELEASE_LSB+:DEPTH_W] = throttle_release_r[level];
          end
          if (i_offset == ADDR_GRANT_SPACING_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
            o_hit                     = 1'b1;
            o_read_value[CYCLE_W-1:0] = grant_spacing_r[level];
          end
        end
      end
    endcase
  end

  // Merge the written bytes into the register as it reads
  assign write_image = (o_read_value & ~i_byte_mask) | (i_wdata & i_byte_mask);

  // Write the addressed register
  always_comb begin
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

    if (i_write) begin
      case (i_offset)
        ADDR_ROUND_PERIOD:  round_period_nxt = write_image[LOW_LSB+:CYCLE_W];
        ADDR_ROUND_TIMEOUT: round_timeout_nxt = write_image[LOW_LSB+:CYCLE_W];
        ADDR_START_TIMEOUT: start_timeout_nxt = write_image;
        ADDR_LINK_LIMIT:    link_limit_nxt = write_image[LOW_LSB+:LINK_LIMIT_W];
        ADDR_WINDOW_BUDGET: window_budget_nxt = write_image[LOW_LSB+:CYCLE_W];
        ADDR_CLUSTER_CAP:   cluster_cap_nxt = write_image[LOW_LSB+:CLUSTER_CAP_W];
        ADDR_HOT_THRESHOLD: hot_threshold_nxt = write_image[LOW_LSB+:HOT_THRESHOLD_W];
        ADDR_STALL_DEPTH: begin
          stall_depth_rise_nxt    = write_image[RISE_LSB+:DEPTH_W];
          stall_depth_release_nxt = write_image[RELEASE_LSB+:DEPTH_W];
        end
        ADDR_STALL_TIME:    stall_time_nxt = write_image[LOW_LSB+:CYCLE_W];
        ADDR_RATE: begin
          rate_hyst_nxt = write_image[RATE_HYST_LSB+:CYCLE_W];
          avg_shift_nxt = write_image[AVG_SHIFT_LSB+:AVG_SHIFT_W];
        end
        default: begin
          for (int level = 0; level < THROTTLE_LEVELS; level++) begin
            if (i_offset == ADDR_THROTTLE_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
              throttle_rise_nxt[level]    = write_image[RISE_LSB+:DEPTH_W];
              throttle_release_nxt[level] = write_image[RELEASE_LSB+:DEPTH_W];
            end
            if (i_offset == ADDR_GRANT_SPACING_1 + APB_ADDR_W'(level * REG_STRIDE)) begin
              grant_spacing_nxt[level] = write_image[LOW_LSB+:CYCLE_W];
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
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
    end else begin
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
    end
  end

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
  a_write_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      i_write
  ) && (!i_write || !$isunknown(
      {i_offset, write_image}
  )))
  else $error("threshold write is unknown");

  a_unwritten_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_write |=> $stable(
      {
        round_period_r,
        round_timeout_r,
        start_timeout_r,
        link_limit_r,
        window_budget_r,
        cluster_cap_r,
        hot_threshold_r,
        stall_depth_rise_r,
        stall_depth_release_r,
        stall_time_r,
        throttle_rise_r,
        throttle_release_r,
        grant_spacing_r,
        rate_hyst_r,
        avg_shift_r
      }
  ))
  else $error("threshold changed without a write");
`endif

endmodule
