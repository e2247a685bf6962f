// Valid/ready FIFO

module amb_fifo #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 4,
    parameter  bit          INPUT_HOLD = 1'b1,
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam int unsigned SLOTS = 1 << PTR_W;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  WIDTH-1:0] store_r   [DEPTH];
  logic [  WIDTH-1:0] read_slots[SLOTS];
  logic [  PTR_W-1:0] head_r;
  logic [  PTR_W-1:0] head_nxt;
  logic [  PTR_W-1:0] tail_r;
  logic [  PTR_W-1:0] tail_nxt;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               push;
  logic               pop;

  // Pad the entries to a power of two, so the head never reads past them
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    if (slot < DEPTH) begin : g_entry
      assign read_slots[slot] = store_r[slot];
    end else begin : g_pad
      assign read_slots[slot] = '0;
    end
  end

  assign o_ready = (count_r != FULL);
  assign o_valid = (count_r != '0);
  assign o_data  = read_slots[head_r];
  assign o_count = count_r;

  assign push    = i_valid && o_ready;
  assign pop     = o_valid && i_ready;

  // Step the pointers and the count
  always_comb begin
    head_nxt  = head_r;
    tail_nxt  = tail_r;
    count_nxt = count_r;
    if (pop) begin
      head_nxt = (head_r == LAST) ? '0 : head_r + 1'b1;
    end
    if (push) begin
      tail_nxt = (tail_r == LAST) ? '0 : tail_r + 1'b1;
    end
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (pop && !push) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r  <= '0;
      tail_r  <= '0;
      count_r <= '0;
    end else begin
      head_r  <= head_nxt;
      tail_r  <= tail_nxt;
      count_r <= count_nxt;
    end
  end

  // Write the entry
  always_ff @(posedge i_clk) begin
    if (push) begin
      store_r[tail_r] <= i_data;
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r <= FULL)
  else $error("FIFO count %0d above depth %0d", count_r, DEPTH);

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && count_r == FULL && !pop |=> count_r == FULL)
  else $error("FIFO overflow");

  a_no_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && count_r == '0 && !push |=> count_r == '0)
  else $error("FIFO underflow");

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (count_r == '0 || count_r == FULL) |-> head_r == tail_r)
  else $error("FIFO pointers disagree with the count");

  a_output_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rst_n && o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("FIFO output changed while stalled");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, i_ready}))
  else $error("FIFO handshake is unknown");

  if (INPUT_HOLD) begin : g_input_hold
    a_input_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rst_n && i_valid && !o_ready |=> i_valid && $stable(
        i_data
    ))
    else $error("FIFO input dropped or changed while refused");
  end
`endif

endmodule
