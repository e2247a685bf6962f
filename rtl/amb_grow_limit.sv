// Growth step limit

module amb_grow_limit
  import amb_pkg::ANC_W, amb_pkg::LAYER_W, amb_pkg::WEIGHT_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS;
#(
    parameter  int unsigned LANES    = amb_pkg::LANES,
    localparam int unsigned STEP_MAX = (1 << WEIGHT_W) - 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    // Phase of the control part
    input  logic                                 i_launch,
    input  logic                                 i_query_phase,
    input  logic                                 i_limit_phase,
    input  logic                                 i_query_entry,
    input  logic                                 i_query_done,
    input  logic                                 i_front_final,
    input  logic                                 i_grow_start,
    input  logic                                 i_stop_scan,
    // Activity results, with the row of lane 0
    input  logic                                 i_res_fire,
    input  logic [     LANES-1:0]                i_res_lane,
    input  logic [     LANES-1:0]                i_res_query,
    input  logic [   LAYER_W-1:0]                i_res_row,
    // Newly active nodes and the limit scan over them
    input  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] i_rows,
    input  logic [MAX_LAYERS-1:0]                i_busy,
    input  logic                                 i_take,
    output logic                                 o_valid,
    output logic [   LAYER_W-1:0]                o_row,
    output logic [     LANES-1:0]                o_lane,
    output logic [     LANES-1:0][    ANC_W-1:0] o_anc,
    output logic [     LANES-1:0][ANC_SLOTS-1:0] o_anc_hot,
    output logic                                 o_on,
    output logic                                 o_idle,
    output logic                                 o_busy,
    output logic                                 o_rows_done,
    // Limits of the retired groups and the step
    input  logic                                 i_retire_valid,
    input  logic                                 i_retire_zero,
    input  logic [     LANES-1:0]                i_retire_lane,
    input  logic [     LANES-1:0][ STEP_MAX-1:0] i_retire_limit_mask,
    output logic                                 o_stage_valid,
    output logic [  WEIGHT_W-1:0]                o_step
);

  // Step of the pass
  logic [  WEIGHT_W-1:0]                step_r;
  logic [  WEIGHT_W-1:0]                step_next;
  logic [  STEP_MAX-1:0]                limit_r;
  logic                                 limit_stage_valid_r;
  logic [     LANES-1:0][ STEP_MAX-1:0] limit_stage_r;
  logic [  STEP_MAX-1:0]                limit_stage_any;

  // Limit scan of the newly active nodes, which follows the activity results
  logic                                 limit_on;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] limit_rows;
  logic [MAX_LAYERS-1:0]                limit_rows_busy;
  logic                                 limit_busy;
  logic                                 limit_start;
  logic                                 limit_stop;
  logic                                 limit_running_r;
  logic                                 limit_started_r;
  logic                                 limit_more_r;
  logic [MAX_LAYERS-1:0]                limit_span_r;
  logic [MAX_LAYERS-1:0]                limit_busy_r;
  logic [     LAYER_W:0]                limit_ready;
  logic [     LAYER_W:0]                result_row_r;
  logic                                 limit_idle;

  // Register the busy rows, which take a cycle through the ancilla mask and the row reduction
  // A row enters the span only once it is final, and the span lags the results by a cycle, so
  // the copy equals the live rows wherever the scan looks (a_busy_rows of the scan).
  always_ff @(posedge i_clk) begin
    limit_busy_r <= i_busy;
  end

  always_comb begin
    for (int r = 0; r < MAX_LAYERS; r++) begin
      limit_rows[r]      = limit_span_r[r] ? i_rows[r] : '0;
      limit_rows_busy[r] = limit_span_r[r] && limit_busy_r[r];
    end
  end

  // Skip the limit scan once an edge limits the step to one
  assign limit_on = (i_query_phase || i_limit_phase) && !limit_r[0];

  // Rows below the latest activity result are final, because results come back in request order.
  // The limit scan takes a row once the row above it is final.
  always_comb begin
    limit_ready = '0;
    if (i_limit_phase) begin
      limit_ready = (LAYER_W + 1)'(MAX_LAYERS);
    end else if (!i_query_done && result_row_r > (LAYER_W + 1)'(1)) begin
      limit_ready = result_row_r - (LAYER_W + 1)'(1);
    end
  end

  assign limit_idle = !limit_running_r && !limit_busy;

  // Run one limit scan a pass from the first final row, and let it wait for the rows that become
  // final while the activity results come back
  assign limit_start = limit_on && !limit_started_r && limit_ready != '0
      && !(i_query_phase && i_front_final);
  assign limit_stop = limit_running_r && (limit_r[0] || i_stop_scan);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_running_r <= 1'b0;
      limit_started_r <= 1'b0;
      limit_more_r    <= 1'b1;
      limit_span_r    <= '0;
      result_row_r    <= '0;
    end else begin
      limit_more_r <= !i_limit_phase;
      // Start the limit scan and end it once its iterator is done, which never meet in one cycle
      if (i_query_entry) begin
        limit_started_r <= 1'b0;
        limit_span_r    <= '0;
        result_row_r    <= '0;
      end else begin
        if (limit_start) begin
          limit_running_r <= 1'b1;
          limit_started_r <= 1'b1;
        end
        if (limit_running_r && (!limit_busy || limit_stop)) begin
          limit_running_r <= 1'b0;
        end
        for (int r = 0; r < MAX_LAYERS; r++) begin
          if ((LAYER_W + 1)'(r) < limit_ready) begin
            limit_span_r[r] <= 1'b1;
          end
        end
      end
      // A query group holds nodes of one row, and the rows below it are final
      if (i_res_fire && i_query_phase && (i_res_query & i_res_lane) != '0) begin
        result_row_r <= {1'b0, i_res_row};
      end
    end
  end

  amb_grow_iter #(
      .LANES(LANES)
  ) u_limit_iter (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (limit_start),
      .i_stop   (i_flush || limit_stop),
      .i_wait   (limit_more_r),
      .i_rows   (limit_rows),
      .i_busy   (limit_rows_busy),
      .i_take   (i_take),
      .o_valid  (o_valid),
      .o_row    (o_row),
      .o_lane   (o_lane),
      .o_anc    (o_anc),
      .o_anc_hot(o_anc_hot),
      .o_busy   (limit_busy)
  );

  assign o_on        = limit_on;
  assign o_idle      = limit_idle;
  assign o_busy      = limit_busy;
  assign o_rows_done = limit_started_r && !limit_running_r;

  // Step limits of a retired group, merged into the running limit a cycle later
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_stage_valid_r <= 1'b0;
    end else begin
      limit_stage_valid_r <= i_retire_valid && !i_retire_zero;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_retire_valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        limit_stage_r[lane] <= i_retire_lane[lane] ? i_retire_limit_mask[lane] : '0;
      end
    end
  end

  always_comb begin
    limit_stage_any = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      limit_stage_any = limit_stage_any | limit_stage_r[lane];
    end
  end

  // Take the smallest limit as the step, and one where no edge sets a limit
  always_comb begin
    step_next = WEIGHT_W'(1);
    for (int j = STEP_MAX - 1; j >= 0; j--) begin
      if (limit_r[j]) begin
        step_next = WEIGHT_W'(j + 1);
      end
    end
  end

  // The limits of a growth scan hold for the next pass, together with those of its new nodes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      limit_r <= '0;
      step_r  <= WEIGHT_W'(1);
    end else if (i_launch) begin
      limit_r <= '0;
      step_r  <= WEIGHT_W'(1);
    end else if (i_grow_start) begin
      limit_r <= '0;
      step_r  <= step_next;
    end else if (limit_stage_valid_r) begin
      limit_r <= limit_r | limit_stage_any;
    end
  end

  assign o_stage_valid = limit_stage_valid_r;
  assign o_step        = step_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar r = 0; r < MAX_LAYERS; r++) begin : g_span_assertions
    a_limit_span :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_query_phase && limit_span_r[r] |-> (LAYER_W + 1)'(r) + 2 <= result_row_r)
    else $error("limit scan row range holds row %0d before the row above it is final", r);
  end

  a_limit_rows_final :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_take && i_query_phase |-> (LAYER_W + 1)'(o_row) + 2 <= result_row_r)
  else $error("limit scan read row %0d before the activity of the row above was final", o_row);

`endif

endmodule
