// Monitor grant and stall proof

module amb_monitor_harness
  import amb_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_enable,
    input logic                                    i_initializing,
    input logic                                    i_start,
    input logic                                    i_first_round,
    input logic [        DEPTH_W-1:0]              i_depth,
    input logic                                    i_window_launch,
    input logic                                    i_window_commit,
    input logic [    LOST_CAUSES-1:0]              i_lost_event,
    input logic [         DIST_W-1:0]              i_distance,
    input logic [        CYCLE_W-1:0]              i_round_period,
    input logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] i_throttle_rise,
    input logic [THROTTLE_LEVELS-1:0][DEPTH_W-1:0] i_throttle_release,
    input logic [THROTTLE_LEVELS-1:0][CYCLE_W-1:0] i_grant_spacing,
    input logic [        CYCLE_W-1:0]              i_rate_hyst,
    input logic [    AVG_SHIFT_W-1:0]              i_avg_shift,
    input logic [        DEPTH_W-1:0]              i_stall_depth_rise,
    input logic [        DEPTH_W-1:0]              i_stall_depth_release,
    input logic [        CYCLE_W-1:0]              i_stall_time,
    input logic                                    i_tinj_req
);

  logic                            tinj_grant;
  logic          [ THROTTLE_W-1:0] throttle_level;
  logic                            stall;
  stall_reason_e                   stall_reason;
  logic                            patch_lost;
  logic          [LOST_CAUSES-1:0] lost_cause;
  logic          [    CYCLE_W-1:0] avg_decode;
  logic          [    CYCLE_W-1:0] max_decode;
  logic          [    DEPTH_W-1:0] peak_depth;

  amb_monitor u_monitor (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_enable             (i_enable),
      .i_initializing       (i_initializing),
      .i_start              (i_start),
      .i_first_round        (i_first_round),
      .i_depth              (i_depth),
      .i_window_launch      (i_window_launch),
      .i_window_commit      (i_window_commit),
      .i_lost_event         (i_lost_event),
      .i_distance           (i_distance),
      .i_round_period       (i_round_period),
      .i_throttle_rise      (i_throttle_rise),
      .i_throttle_release   (i_throttle_release),
      .i_grant_spacing      (i_grant_spacing),
      .i_rate_hyst          (i_rate_hyst),
      .i_avg_shift          (i_avg_shift),
      .i_stall_depth_rise   (i_stall_depth_rise),
      .i_stall_depth_release(i_stall_depth_release),
      .i_stall_time         (i_stall_time),
      .i_tinj_req           (i_tinj_req),
      .o_tinj_grant         (tinj_grant),
      .o_throttle_level     (throttle_level),
      .o_stall              (stall),
      .o_stall_reason       (stall_reason),
      .o_patch_lost         (patch_lost),
      .o_lost_cause         (lost_cause),
      .o_avg_decode         (avg_decode),
      .o_max_decode         (max_decode),
      .o_peak_depth         (peak_depth)
  );

  // Remember the previous cycle
  // The harness registers start from known values because the solver begins in an arbitrary
  // state, and only the first cycle is assumed to be in reset.
  logic past_valid_r = 1'b0;
  logic past_rst_n_r = 1'b0;
  logic past_enable_r = 1'b0;
  logic past_initializing_r = 1'b0;
  logic past_req_r = 1'b0;
  logic past_grant_r = 1'b0;
  logic past_lost_r = 1'b0;

  always_ff @(posedge i_clk) begin
    past_valid_r        <= 1'b1;
    past_rst_n_r        <= i_rst_n;
    past_enable_r       <= i_enable;
    past_initializing_r <= i_initializing;
    past_req_r          <= i_tinj_req;
    past_grant_r        <= tinj_grant;
    past_lost_r         <= patch_lost;
  end

  // Start in reset
  always_comb begin
    if (!past_valid_r) begin
      assume (!i_rst_n);
    end
  end

  // Grant and stall rules
  always_ff @(posedge i_clk) begin
    if (past_valid_r) begin
      assert (!(tinj_grant && stall));
      assert (!(past_grant_r && tinj_grant));
      assert (!tinj_grant || past_req_r);
      assert (past_enable_r || stall);
      assert (!past_initializing_r || stall);
      assert (!patch_lost || stall);
      assert (stall == (stall_reason != STALL_NONE));
      assert (!past_enable_r || !past_lost_r || !past_rst_n_r || patch_lost);
      assert (past_enable_r || !patch_lost);
      assert (past_rst_n_r || (stall && stall_reason == STALL_DISABLED && !tinj_grant && !patch_lost));
    end
  end

  // Show that grants, stalls and loss are reached
  always_ff @(posedge i_clk) begin
    if (past_valid_r && past_rst_n_r) begin
      cover (tinj_grant);
      cover (past_grant_r && !stall && !tinj_grant && i_tinj_req);
      cover (patch_lost && stall_reason == STALL_LOST);
      cover (past_lost_r && !patch_lost);
      cover (stall_reason == STALL_TIME);
      cover (throttle_level == 3'd4 && tinj_grant);
    end
  end

endmodule
