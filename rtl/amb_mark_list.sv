// Mark list of one stabilizer type

module amb_mark_list
  import amb_pkg::LAYER_W, amb_pkg::MARK_LIST_SIZE;
  import amb_pkg::mark_t, amb_pkg::mark_status_t;
#(
    localparam int unsigned ADDR_W  = $clog2(MARK_LIST_SIZE),
    localparam int unsigned COUNT_W = $clog2(MARK_LIST_SIZE + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_flush,
    // Window start
    input  logic                       i_launch,
    input  logic                       i_enable,
    input  logic         [LAYER_W-1:0] i_layers,
    input  logic                       i_bottom_open,
    // Marks from the other type
    input  logic                       i_mark_valid,
    input  mark_t                      i_mark,
    input  logic                       i_marks_end,
    // Reads of the write engine, data the cycle after the fetch
    output logic                       o_pending,
    input  logic                       i_fetch,
    output mark_t                      o_mark,
    // Window state
    output logic                       o_ended,
    output mark_status_t               o_status
);

  logic               enable_r;
  logic [LAYER_W-1:0] layers_r;
  logic               bottom_open_r;
  logic               ended_r;
  logic               overflow_r;
  logic [COUNT_W-1:0] accepted_r;
  logic [ ADDR_W-1:0] head_r;
  logic [ ADDR_W-1:0] tail_r;
  logic [COUNT_W-1:0] count_r;
  logic               present;
  logic               take;
  logic               overflow;

  // Drop a mark on a layer that holds no node of this type
  assign present = !(bottom_open_r && i_mark.layer == '0) && (i_mark.layer < layers_r);
  assign take     = i_mark_valid && enable_r && present && !overflow_r
      && (accepted_r != COUNT_W'(MARK_LIST_SIZE));
  assign overflow = i_mark_valid && enable_r && present && !overflow_r
      && (accepted_r == COUNT_W'(MARK_LIST_SIZE));

  amb_ram_2p #(
      .WORDS(MARK_LIST_SIZE),
      .WIDTH($bits(mark_t))
  ) u_list (
      .i_clk    (i_clk),
      .i_a_en   (take),
      .i_a_we   (1'b1),
      .i_a_addr (tail_r),
      .i_a_wdata(i_mark),
      .i_a_wmask({$bits(mark_t) {1'b1}}),
      .o_a_rdata(),
      .i_b_en   (i_fetch),
      .i_b_we   (1'b0),
      .i_b_addr (head_r),
      .i_b_wdata('0),
      .i_b_wmask('0),
      .o_b_rdata(o_mark)
  );

  // Take the shape and the mode of the window at launch
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      enable_r <= 1'b0;
    end else if (i_launch) begin
      enable_r <= i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_launch) begin
      layers_r      <= i_layers;
      bottom_open_r <= i_bottom_open;
    end
  end

  // Count, store and read the marks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      ended_r    <= 1'b0;
      overflow_r <= 1'b0;
      accepted_r <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
    end else if (i_launch) begin
      ended_r    <= i_marks_end;
      overflow_r <= 1'b0;
      accepted_r <= '0;
      head_r     <= '0;
      tail_r     <= '0;
      count_r    <= '0;
    end else begin
      if (i_marks_end) begin
        ended_r <= 1'b1;
      end
      if (overflow) begin
        overflow_r <= 1'b1;
      end
      if (take) begin
        accepted_r <= accepted_r + 1'b1;
        tail_r     <= tail_r + 1'b1;
      end
      if (i_fetch) begin
        head_r <= head_r + 1'b1;
      end
      count_r <= count_r + COUNT_W'(take) - COUNT_W'(i_fetch);
    end
  end

  // An overflowed list is not read further, because pass 2 ignores every mark bit then
  assign o_pending = (count_r != '0) && !overflow_r;
  assign o_ended   = ended_r;
  assign o_status  = '{overflow: overflow_r, applied: (accepted_r != '0) && !overflow_r};

  // Assertions
`ifndef SYNTHESIS
  a_fetch_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fetch |-> o_pending && !i_launch)
  else $error("mark list read while empty");

  a_count_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r <= accepted_r && accepted_r <= COUNT_W'(MARK_LIST_SIZE))
  else $error("mark list holds %0d of %0d accepted marks", count_r, accepted_r);

  a_mark_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_mark_valid |-> !$isunknown(i_mark))
  else $error("mark with unknown fields");

  a_no_mark_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ended_r |-> !i_mark_valid)
  else $error("mark after the end of the marks");

  a_mark_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_mark_valid |-> i_mark.layer < LAYER_W'(amb_pkg::MAX_LAYERS))
  else $error("mark on layer %0d", i_mark.layer);
`endif

endmodule
