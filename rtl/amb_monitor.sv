// Backlog monitor

module amb_monitor
  import amb_pkg::*;
(
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                                             i_enable,
    input  logic                                             i_initializing,
    input  logic                                             i_start,
    input  logic                                             i_first_round,
    input  logic          [        DEPTH_W-1:0]              i_depth,
    input  logic                                             i_window_launch,
    input  logic                                             i_window_commit,
    input  logic          [    LOST_CAUSES-1:0]              i_lost_event,
    input  logic          [         DIST_W-1:0]              i_distance,
    input  logic          [        CYCLE_W-1:0]              i_round_period,
    input  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] i_throttle_rise,
    input  logic          [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] i_throttle_release,
    input  logic          [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] i_grant_spacing,
    input  logic          [        CYCLE_W-1:0]              i_rate_hyst,
    input  logic          [    AVG_SHIFT_W-1:0]              i_avg_shift,
    input  logic          [        DEPTH_W-1:0]              i_stall_depth_rise,
    input  logic          [        DEPTH_W-1:0]              i_stall_depth_release,
    input  logic          [        CYCLE_W-1:0]              i_stall_time,
    input  logic                                             i_tinj_req,
    output logic                                             o_tinj_grant,
    output logic          [     THROTTLE_W-1:0]              o_throttle_level,
    output logic                                             o_stall,
    output stall_reason_e                                    o_stall_reason,
    output logic                                             o_patch_lost,
    output logic          [    LOST_CAUSES-1:0]              o_lost_cause,
    output logic          [        CYCLE_W-1:0]              o_avg_decode,
    output logic          [        CYCLE_W-1:0]              o_max_decode,
    output logic          [        DEPTH_W-1:0]              o_peak_depth
);

  localparam int unsigned PERIOD_W = DIST_W + CYCLE_W;
  localparam int unsigned COMPARE_W = PERIOD_W + 1;
  localparam logic [CYCLE_W-1:0] CYCLE_MAX = '1;

  // Cause of each stall reason, indexed by its code
  localparam int unsigned REASONS = int'(STALL_TIME) + 1;

  // Window timing
  logic                                running_r;
  logic                                running_nxt;
  logic          [        CYCLE_W-1:0] elapsed_r;
  logic          [        CYCLE_W-1:0] elapsed_nxt;
  logic          [       PERIOD_W-1:0] period_r;
  logic          [          CYCLE_W:0] decode_delta;
  logic          [        CYCLE_W-1:0] decode_step;
  logic          [        CYCLE_W-1:0] avg_r;
  logic          [        CYCLE_W-1:0] avg_nxt;
  logic          [        CYCLE_W-1:0] max_r;
  logic          [        CYCLE_W-1:0] max_nxt;
  logic          [        DEPTH_W-1:0] peak_r;
  logic          [        DEPTH_W-1:0] peak_nxt;

  // Throttle
  logic          [THROTTLE_LEVELS-1:0] depth_ask_r;
  logic          [THROTTLE_LEVELS-1:0] depth_ask_nxt;
  logic          [      COMPARE_W-1:0] rate_margin;
  logic          [      COMPARE_W-1:0] elapsed_margin;
  logic                                rate_release;
  logic                                elapsed_release;
  logic                                rate_ask_r;
  logic                                rate_ask_nxt;
  logic                                elapsed_ask_r;
  logic                                elapsed_ask_nxt;
  logic          [     THROTTLE_W-1:0] level_r;
  logic          [     THROTTLE_W-1:0] level_nxt;

  // Stall and patch lost
  logic                                patch_lost_r;
  logic                                patch_lost_nxt;
  logic          [    LOST_CAUSES-1:0] lost_cause_r;
  logic          [    LOST_CAUSES-1:0] lost_cause_nxt;
  logic                                linked_r;
  logic                                linked_nxt;
  logic                                depth_stall_r;
  logic                                depth_stall_nxt;
  logic                                time_stall_r;
  logic                                time_stall_nxt;
  logic          [        REASONS-1:0] cause_nxt;
  logic                                stall_r;
  logic                                stall_nxt;
  stall_reason_e                       reason_r;
  stall_reason_e                       reason_nxt;

  // Grants
  logic          [        CYCLE_W-1:0] since_r;
  logic          [        CYCLE_W-1:0] since_nxt;
  logic                                spacing_met;
  logic                                grant_r;
  logic                                grant_nxt;

  // Hysteresis of one threshold pair, set wins
  function automatic logic hysteresis(input logic held, input logic above, input logic below);
    if (above) begin
      return 1'b1;
    end
    if (below) begin
      return 1'b0;
    end
    return held;
  endfunction

  // Time the window in progress
  always_comb begin
    running_nxt = running_r && !i_window_commit;
    elapsed_nxt = '0;
    if (i_window_launch) begin
      running_nxt = 1'b1;
      elapsed_nxt = CYCLE_W'(1);
    end else if (running_nxt) begin
      elapsed_nxt = (elapsed_r == CYCLE_MAX) ? CYCLE_MAX : elapsed_r + 1'b1;
    end

    // A window is abandoned whenever decoding stops
    if (!i_enable || i_initializing || patch_lost_r) begin
      running_nxt = 1'b0;
      elapsed_nxt = '0;
    end
  end

  // Form the window period
  always_ff @(posedge i_clk) begin
    period_r <= PERIOD_W'(i_distance) * PERIOD_W'(i_round_period);
  end

  // Average the decode time
  assign decode_delta = {1'b0, elapsed_r} - {1'b0, avg_r};
  assign decode_step  = CYCLE_W'($signed(decode_delta) >>> i_avg_shift);

  always_comb begin
    avg_nxt = avg_r;
    max_nxt = max_r;
    if (i_window_commit) begin
      avg_nxt = avg_r + decode_step;
      max_nxt = (elapsed_r > max_r) ? elapsed_r : max_r;
    end
    if (i_start) begin
      avg_nxt = '0;
      max_nxt = '0;
    end
  end

  // Track the peak depth
  // The output takes this cycle's value instead of the register, because QUEUE_DEPTH reads the
  // live depth beside it and must never show a lower peak.
  always_comb begin
    peak_nxt = (i_depth > peak_r) ? i_depth : peak_r;
    if (i_start) begin
      peak_nxt = i_depth;
    end
  end

  // Measure the headroom below the window period.
  // The release test avg + RATE_HYST < P is taken as P - avg > RATE_HYST, so the hysteresis input
  // meets only a comparator. The difference is signed and cannot overflow.
  assign rate_margin = COMPARE_W'(period_r) - COMPARE_W'(avg_r);
  assign elapsed_margin = COMPARE_W'(period_r) - COMPARE_W'(elapsed_r);
  assign rate_release = !rate_margin[COMPARE_W-1] && (rate_margin > COMPARE_W'(i_rate_hyst));
  assign elapsed_release = !elapsed_margin[COMPARE_W-1]
      && (elapsed_margin > COMPARE_W'(i_rate_hyst));

  // Compare throttle thresholds
  always_comb begin
    for (int level = 0; level < THROTTLE_LEVELS; level++) begin
      depth_ask_nxt[level] = hysteresis(depth_ask_r[level], i_depth >= i_throttle_rise[level],
                                        i_depth < i_throttle_release[level]);
    end
    rate_ask_nxt = hysteresis(rate_ask_r, COMPARE_W'(avg_r) >= COMPARE_W'(period_r), rate_release);
    elapsed_ask_nxt =
        hysteresis(elapsed_ask_r, COMPARE_W'(elapsed_r) >= COMPARE_W'(period_r), elapsed_release);
  end

  // Pick the highest level asked
  always_comb begin
    level_nxt = (rate_ask_r || elapsed_ask_r) ? THROTTLE_W'(1) : '0;
    for (int level = 0; level < THROTTLE_LEVELS; level++) begin
      if (depth_ask_r[level] && THROTTLE_W'(level + 1) > level_nxt) begin
        level_nxt = THROTTLE_W'(level + 1);
      end
    end
  end

  // Collect the stall causes
  assign patch_lost_nxt = i_enable && (patch_lost_r || (|i_lost_event));
  assign linked_nxt = i_enable && (linked_r || i_first_round);
  assign depth_stall_nxt = hysteresis(
      depth_stall_r, i_depth >= i_stall_depth_rise, i_depth < i_stall_depth_release
  );
  assign time_stall_nxt = running_nxt && !i_window_commit &&
      (time_stall_r || (running_r && elapsed_r >= i_stall_time));

  always_comb begin
    lost_cause_nxt = i_start ? '0 : lost_cause_r;
    if (i_enable) begin
      lost_cause_nxt = lost_cause_nxt | i_lost_event;
    end
  end

  always_comb begin
    cause_nxt                 = '0;
    cause_nxt[STALL_LOST]     = patch_lost_nxt;
    cause_nxt[STALL_DISABLED] = !i_enable;
    cause_nxt[STALL_INIT]     = i_initializing;
    cause_nxt[STALL_NO_LINK]  = i_enable && !linked_nxt;
    cause_nxt[STALL_DEPTH]    = depth_stall_nxt;
    cause_nxt[STALL_TIME]     = time_stall_nxt;
  end

  // Name the lowest code that holds
  always_comb begin
    reason_nxt = STALL_NONE;
    for (int code = REASONS - 1; code > STALL_NONE; code--) begin
      if (cause_nxt[code]) begin
        reason_nxt = stall_reason_e'(code);
      end
    end
  end

  assign stall_nxt = |cause_nxt;

  // Pace the grants
  always_comb begin
    spacing_met = 1'b1;
    for (int level = 0; level < THROTTLE_LEVELS; level++) begin
      if (level_r == THROTTLE_W'(level + 1)) begin
        spacing_met = {1'b0, since_r} + 1'b1 >= {1'b0, i_grant_spacing[level]};
      end
    end
  end

  // Decide the grant on the stall of the grant cycle, so the two never overlap
  assign grant_nxt = i_tinj_req && !grant_r && !stall_nxt && spacing_met;

  always_comb begin
    since_nxt = (since_r == CYCLE_MAX) ? CYCLE_MAX : since_r + 1'b1;
    if (grant_nxt) begin
      since_nxt = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r     <= 1'b0;
      elapsed_r     <= '0;
      avg_r         <= '0;
      max_r         <= '0;
      peak_r        <= '0;
      depth_ask_r   <= '0;
      rate_ask_r    <= 1'b0;
      elapsed_ask_r <= 1'b0;
      level_r       <= '0;
      patch_lost_r  <= 1'b0;
      lost_cause_r  <= '0;
      linked_r      <= 1'b0;
      depth_stall_r <= 1'b0;
      time_stall_r  <= 1'b0;
      stall_r       <= 1'b1;
      reason_r      <= STALL_DISABLED;
      since_r       <= CYCLE_MAX;
      grant_r       <= 1'b0;
    end else begin
      running_r     <= running_nxt;
      elapsed_r     <= elapsed_nxt;
      avg_r         <= avg_nxt;
      max_r         <= max_nxt;
      peak_r        <= peak_nxt;
      depth_ask_r   <= depth_ask_nxt;
      rate_ask_r    <= rate_ask_nxt;
      elapsed_ask_r <= elapsed_ask_nxt;
      level_r       <= level_nxt;
      patch_lost_r  <= patch_lost_nxt;
      lost_cause_r  <= lost_cause_nxt;
      linked_r      <= linked_nxt;
      depth_stall_r <= depth_stall_nxt;
      time_stall_r  <= time_stall_nxt;
      stall_r       <= stall_nxt;
      reason_r      <= reason_nxt;
      since_r       <= since_nxt;
      grant_r       <= grant_nxt;
    end
  end

  assign o_tinj_grant     = grant_r;
  assign o_throttle_level = level_r;
  assign o_stall          = stall_r;
  assign o_stall_reason   = reason_r;
  assign o_patch_lost     = patch_lost_r;
  assign o_lost_cause     = lost_cause_r;
  assign o_avg_decode     = avg_r;
  assign o_max_decode     = max_r;
  assign o_peak_depth     = peak_nxt;

  // Assertions
`ifndef SYNTHESIS
  a_no_grant_in_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tinj_grant |-> !o_stall)
  else $error("grant while stall is high");

  a_no_back_to_back_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tinj_grant |=> !o_tinj_grant)
  else $error("grant in the cycle after a grant");

  a_grant_needs_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_tinj_req |=> !o_tinj_grant)
  else $error("grant without a request");

  a_stall_while_disabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> o_stall)
  else $error("stall low while disabled");

  a_stall_while_initializing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_initializing |=> o_stall)
  else $error("stall low while initializing");

  a_stall_while_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_patch_lost |-> o_stall)
  else $error("stall low while the patch is lost");

  a_lost_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_patch_lost && i_enable |=> o_patch_lost)
  else $error("patch lost fell while enabled");

  a_lost_cleared_by_disable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> !o_patch_lost)
  else $error("patch lost held while disabled");

  a_reason_matches_stall :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall == (o_stall_reason != STALL_NONE))
  else $error("stall %b with reason %0d", o_stall, o_stall_reason);

  a_peak_not_below_depth :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peak_depth >= i_depth)
  else $error("peak depth %0d below depth %0d", o_peak_depth, i_depth);

  a_level_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_throttle_level <= THROTTLE_W'(THROTTLE_LEVELS))
  else $error("throttle level %0d", o_throttle_level);
`endif

endmodule
