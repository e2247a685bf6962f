// Window layer loader

module amb_window_load
  import amb_pkg::*;
#(
    localparam int unsigned BUFFER_SLOTS   = 4,
    localparam int unsigned BUFFER_COUNT_W = $clog2(BUFFER_SLOTS + 1),
    localparam int unsigned READ_LATENCY   = 2
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_clear,
    input  logic                           i_enable,
    input  logic                           i_offer,
    input  logic        [      DIST_W-1:0] i_distance,
    input  basis_e                         i_init_basis,
    input  logic                           i_first_window,
    input  logic        [     MAX_ANC-1:0] i_carry_x,
    input  logic        [     MAX_ANC-1:0] i_carry_z,
    input  logic        [     DEPTH_W-1:0] i_depth,
    output logic                           o_rd_valid,
    output logic        [QUEUE_ADDR_W-1:0] o_rd_offset,
    input  logic                           i_rd_valid,
    input  queue_rec_t                     i_rd_rec,
    output logic                           o_load_valid_x,
    output logic                           o_load_valid_z,
    input  logic                           i_load_ready_x,
    input  logic                           i_load_ready_z,
    output layer_load_t                    o_load_x,
    output layer_load_t                    o_load_z,
    output logic                           o_complete,
    output logic                           o_final,
    output logic        [     LAYER_W-1:0] o_final_layer,
    output basis_e                         o_final_basis,
    output logic                           o_final_raw
);

  localparam logic [LAYER_W-1:0] LAYER_ZERO = '0;

  logic       [       LAYER_W-1:0]             window_layers;
  logic       [       LAYER_W-1:0]             offset_r;
  logic       [       LAYER_W-1:0]             offset_nxt;
  logic       [       LAYER_W-1:0]             layer_r;
  logic       [       LAYER_W-1:0]             layer_nxt;
  logic       [BUFFER_COUNT_W-1:0]             slots_r;
  logic       [BUFFER_COUNT_W-1:0]             slots_nxt;
  logic       [  READ_LATENCY-1:0]             pending_r;
  logic       [  READ_LATENCY-1:0]             pending_nxt;
  logic                                        complete_r;
  logic                                        complete_nxt;
  logic                                        final_r;
  logic                                        final_nxt;
  logic       [       LAYER_W-1:0]             final_layer_r;
  logic       [       LAYER_W-1:0]             final_layer_nxt;
  basis_e                                      final_basis_r;
  basis_e                                      final_basis_nxt;
  logic                                        final_raw_r;
  logic                                        final_raw_nxt;
  logic                                        issue;
  logic                                        take;
  logic                                        fire_x;
  logic                                        fire_z;
  logic                                        taken_x_r;
  logic                                        taken_z_r;

  logic                                        buffer_rst_n;
  logic                                        buffer_ready;
  logic                                        buffer_valid;
  logic                                        buffer_head;
  queue_rec_t                                  head;
  logic       [BUFFER_COUNT_W-1:0]             unused_buffer_count;

  logic                                        head_final;
  logic                                        bottom_layer;
  logic                                        blank_x;
  logic                                        blank_z;
  logic       [      MAX_DATA-1:0][CODE_W-1:0] space_code;

  assign window_layers = {i_distance, 1'b0};

  // Request the next record while it is in the queue and a slot is free
  assign issue = i_enable && !i_clear && (offset_r < window_layers)
      && (DEPTH_W'(offset_r) < i_depth) && (slots_r < BUFFER_COUNT_W'(BUFFER_SLOTS));
  assign o_rd_valid = issue;
  assign o_rd_offset = QUEUE_ADDR_W'(offset_r);

  // Buffer returned records, emptied when the window is abandoned
  assign buffer_rst_n = i_rst_n && !i_clear;

  amb_fifo #(
      .WIDTH(QUEUE_REC_W),
      .DEPTH(BUFFER_SLOTS)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(buffer_rst_n),
      .i_valid(i_rd_valid && pending_r[READ_LATENCY-1]),
      .o_ready(buffer_ready),
      .i_data (i_rd_rec),
      .o_valid(buffer_head),
      .i_ready(take),
      .o_data (head),
      .o_count(unused_buffer_count)
  );

  // Offer each layer to both decoders once the window has its weight table, and drop it once both
  // have taken it
  assign buffer_valid   = buffer_head && i_offer;
  assign o_load_valid_x = buffer_valid && !taken_x_r;
  assign o_load_valid_z = buffer_valid && !taken_z_r;
  assign fire_x         = o_load_valid_x && i_load_ready_x;
  assign fire_z         = o_load_valid_z && i_load_ready_z;
  assign take           = (taken_x_r || fire_x) && (taken_z_r || fire_z);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear || take) begin
      taken_x_r <= 1'b0;
      taken_z_r <= 1'b0;
    end else begin
      taken_x_r <= taken_x_r || fire_x;
      taken_z_r <= taken_z_r || fire_z;
    end
  end

  // Build both layers from the head record
  assign head_final = (head.status == ROUND_FINAL);
  assign bottom_layer = (layer_r == LAYER_ZERO);
  assign blank_x = (bottom_layer && i_first_window && i_init_basis != BASIS_X)
      || (head_final && head.basis != BASIS_X);
  assign blank_z = (bottom_layer && i_first_window && i_init_basis != BASIS_Z)
      || (head_final && head.basis != BASIS_Z);

  always_comb begin
    for (int q = 0; q < MAX_DATA; q++) begin
      if (head_final) begin
        space_code[q] = CODE_NORMAL;
      end else if (head.data_erase[q]) begin
        space_code[q] = CODE_ERASED;
      end else if (head.data_leak[q]) begin
        space_code[q] = CODE_LEAKED;
      end else begin
        space_code[q] = CODE_NORMAL;
      end
    end
  end

  // The data layer of a FINAL record has no time edge, and an absent layer must not fuse anything
  always_comb begin
    o_load_x.layer      = layer_r;
    o_load_x.events     = head.events_x ^ (bottom_layer ? i_carry_x : '0);
    o_load_x.time_code  = head.time_code_x;
    o_load_x.space_code = space_code;
    if (head_final) begin
      o_load_x.time_code = {MAX_ANC{CODE_NORMAL}};
    end
    if (blank_x) begin
      o_load_x.events     = '0;
      o_load_x.space_code = {MAX_DATA{CODE_NORMAL}};
    end

    o_load_z.layer      = layer_r;
    o_load_z.events     = head.events_z ^ (bottom_layer ? i_carry_z : '0);
    o_load_z.time_code  = head.time_code_z;
    o_load_z.space_code = space_code;
    if (head_final) begin
      o_load_z.time_code = {MAX_ANC{CODE_NORMAL}};
    end
    if (blank_z) begin
      o_load_z.events     = '0;
      o_load_z.space_code = {MAX_DATA{CODE_NORMAL}};
    end
  end

  // Track requests, slots and loaded layers
  always_comb begin
    offset_nxt      = offset_r;
    layer_nxt       = layer_r;
    slots_nxt       = slots_r;
    pending_nxt     = {pending_r[READ_LATENCY-2:0], issue};
    complete_nxt    = complete_r;
    final_nxt       = final_r;
    final_layer_nxt = final_layer_r;
    final_basis_nxt = final_basis_r;
    final_raw_nxt   = final_raw_r;

    if (issue) begin
      offset_nxt = offset_r + 1'b1;
    end
    if (issue && !take) begin
      slots_nxt = slots_r + 1'b1;
    end else if (take && !issue) begin
      slots_nxt = slots_r - 1'b1;
    end

    if (take) begin
      layer_nxt = layer_r + 1'b1;
      if (head_final) begin
        complete_nxt    = 1'b1;
        final_nxt       = 1'b1;
        final_layer_nxt = layer_r;
        final_basis_nxt = head.basis;
        final_raw_nxt   = head.raw_parity;
      end else if (layer_r + 1'b1 == window_layers) begin
        complete_nxt = 1'b1;
      end
    end

    if (i_clear) begin
      offset_nxt   = '0;
      layer_nxt    = '0;
      slots_nxt    = '0;
      pending_nxt  = '0;
      complete_nxt = 1'b0;
      final_nxt    = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      offset_r      <= '0;
      layer_r       <= '0;
      slots_r       <= '0;
      pending_r     <= '0;
      complete_r    <= 1'b0;
      final_r       <= 1'b0;
      final_layer_r <= '0;
      final_basis_r <= BASIS_Z;
      final_raw_r   <= 1'b0;
    end else begin
      offset_r      <= offset_nxt;
      layer_r       <= layer_nxt;
      slots_r       <= slots_nxt;
      pending_r     <= pending_nxt;
      complete_r    <= complete_nxt;
      final_r       <= final_nxt;
      final_layer_r <= final_layer_nxt;
      final_basis_r <= final_basis_nxt;
      final_raw_r   <= final_raw_nxt;
    end
  end

  assign o_complete    = complete_r;
  assign o_final       = final_r;
  assign o_final_layer = final_layer_r;
  assign o_final_basis = final_basis_r;
  assign o_final_raw   = final_raw_r;

  // Assertions
`ifndef SYNTHESIS
  a_read_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_rd_valid |-> pending_r[READ_LATENCY-1] || $past(
      i_clear
  ) || $past(
      i_clear, 2
  ))
  else $error("queue read data without a request");

  a_read_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r[READ_LATENCY-1] |-> i_rd_valid)
  else $error("queue read data missing two cycles after the request");

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pending_r[READ_LATENCY-1] |-> buffer_ready)
  else $error("record buffer overflow");

  a_load_hold_x :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid_x && !i_load_ready_x && !i_clear |=> i_clear || (o_load_valid_x && o_load_x == $past(
      o_load_x
  )))
  else $error("X layer changed before the decoder took it");

  a_load_hold_z :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_load_valid_z && !i_load_ready_z && !i_clear |=> i_clear || (o_load_valid_z && o_load_z == $past(
      o_load_z
  )))
  else $error("Z layer changed before the decoder took it");

  a_slots_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) slots_r <= BUFFER_COUNT_W'(BUFFER_SLOTS))
  else $error("more records in flight than slots");

  a_no_load_after_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) complete_r |-> !buffer_head)
  else $error("record left over after the window was complete");

  a_final_newest :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    buffer_head && head_final |-> !issue && !pending_r[0] && !pending_r[READ_LATENCY-1])
  else $error("record read beyond the FINAL record");
`endif

endmodule
