// Active calibration table

module amb_calib
  import amb_pkg::*;
#(
    localparam int unsigned EXPAND_LANES = 2,
    localparam int unsigned GROUPS       = MAX_ANC / EXPAND_LANES,
    localparam int unsigned GROUP_W      = $clog2(GROUPS)
) (
    input  logic                                      i_clk,
    input  logic                                      i_rst_n,
    input  logic                                      i_enable,
    input  logic       [    DIST_W-1:0]               i_distance,
    input  logic                                      i_config_write,
    input  cal_table_t                                i_shadow,
    input  logic                                      i_pending,
    input  logic                                      i_commit,
    output logic                                      o_copy,
    output logic       [     GEN_W-1:0]               o_generation,
    output logic       [STAB_TYPES-1:0][WEIGHT_W-1:0] o_corr_weight,
    output cal_rows_t                                 o_rows_x,
    output cal_rows_t                                 o_rows_z,
    output logic                                      o_ready
);

  localparam logic [GROUP_W-1:0] LAST_GROUP = GROUP_W'(GROUPS - 1);

  // Table and generation
  cal_table_t               table_r;
  logic       [  GEN_W-1:0] generation_r;
  logic                     copy;

  // Expansion control
  logic                     enable_r;
  logic                     enable_rise;
  logic                     restart;
  logic                     settle_r;
  logic                     issue_r;
  logic       [GROUP_W-1:0] group_r;
  logic                     ready_r;
  logic                     done_x;
  logic                     done_z;

  // Copy the shadow table at a commit, or at once while disabled
  assign copy = i_pending && (i_commit || !i_enable);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      table_r      <= CAL_TABLE_RESET;
      generation_r <= '0;
    end else if (copy) begin
      table_r      <= i_shadow;
      generation_r <= generation_r + 1'b1;
    end
  end

  // Start the expansion again on a new table, a new distance or an enable
  assign enable_rise = i_enable && !enable_r;
  assign restart     = copy || i_config_write || enable_rise;

  // Wait one cycle after a restart, because the code shape registers the distance that a CONFIG
  // write sets only at the end of the following cycle. A core reset starts the expansion of the
  // reset table, so the rows need no reset of their own.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r <= 1'b0;
      settle_r <= 1'b1;
      issue_r  <= 1'b0;
      group_r  <= '0;
      ready_r  <= 1'b0;
    end else begin
      enable_r <= i_enable;
      settle_r <= restart;
      if (restart) begin
        issue_r <= 1'b0;
        group_r <= '0;
        ready_r <= 1'b0;
      end else begin
        if (settle_r) begin
          issue_r <= 1'b1;
          group_r <= '0;
        end else if (issue_r) begin
          issue_r <= group_r != LAST_GROUP;
          group_r <= group_r + 1'b1;
        end
        if (done_x && done_z) begin
          ready_r <= 1'b1;
        end
      end
    end
  end

  // Expand each type
  amb_calib_expand #(
      .TYPE(TYPE_X)
  ) u_expand_x (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_distance   (i_distance),
      .i_flush      (restart),
      .i_issue      (issue_r),
      .i_group      (group_r),
      .i_data_weight(table_r.data_x),
      .i_time_weight(table_r.time_anc),
      .o_rows       (o_rows_x),
      .o_done       (done_x)
  );

  amb_calib_expand #(
      .TYPE(TYPE_Z)
  ) u_expand_z (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_distance   (i_distance),
      .i_flush      (restart),
      .i_issue      (issue_r),
      .i_group      (group_r),
      .i_data_weight(table_r.data_z),
      .i_time_weight(table_r.time_anc),
      .o_rows       (o_rows_z),
      .o_done       (done_z)
  );

  assign o_copy        = copy;
  assign o_generation  = generation_r;
  assign o_corr_weight = table_r.correlated;
  assign o_ready       = ready_r && !restart;

  // Assertions
`ifndef SYNTHESIS
  a_types_together :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_x == done_z)
  else $error("the two expansions finished apart");

  a_rows_stable_while_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ready |=> !o_ready || $stable(
      {o_rows_x, o_rows_z}
  ))
  else $error("expanded rows changed while ready");

  // Count the cycles of ready low after the restart cycle
  int unsigned busy_cycles;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || restart || o_ready) begin
      busy_cycles <= 0;
    end else begin
      busy_cycles <= busy_cycles + 1;
    end
  end

  a_ready_within_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_ready && !restart |-> busy_cycles < 63)
  else $error("expansion took more than 64 cycles");

  a_table_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({table_r, generation_r}))
  else $error("active table is unknown");
`endif

endmodule
