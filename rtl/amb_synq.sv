// Syndrome queue

module amb_synq
  import amb_pkg::*;
#(
    localparam int unsigned WRITE_SLOTS  = 5,
    localparam int unsigned SLOT_COUNT_W = $clog2(WRITE_SLOTS + 1)
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_run,
    input  logic                           i_wr_valid,
    input  detect_out_t                    i_wr_x,
    input  detect_out_t                    i_wr_z,
    input  logic                           i_rd_valid,
    input  logic        [QUEUE_ADDR_W-1:0] i_rd_offset,
    output logic                           o_rd_valid,
    output queue_rec_t                     o_rd_rec,
    input  logic                           i_release,
    input  logic        [     LAYER_W-1:0] i_release_count,
    output logic        [     DEPTH_W-1:0] o_depth,
    output logic                           o_newest_final,
    output logic                           o_overflow
);

  localparam logic [DEPTH_W-1:0] CAPACITY = DEPTH_W'(QUEUE_ROUNDS);

  // Held records
  logic       [QUEUE_ADDR_W-1:0] head_r;
  logic       [QUEUE_ADDR_W-1:0] head_nxt;
  logic       [QUEUE_ADDR_W-1:0] tail_r;
  logic       [QUEUE_ADDR_W-1:0] tail_nxt;
  logic       [     DEPTH_W-1:0] depth_r;
  logic       [     DEPTH_W-1:0] depth_nxt;
  logic       [     DEPTH_W-1:0] depth_released;
  logic       [     DEPTH_W-1:0] held;
  logic                          newest_final_r;
  logic                          newest_final_nxt;
  logic                          overflow;
  logic                          overflow_r;

  // Write buffer
  logic                          slots_rst_n;
  logic                          push;
  logic                          slot_ready;
  logic                          slot_valid;
  logic                          drain;
  queue_rec_t                    arrival;
  queue_rec_t                    slot_head;
  logic       [SLOT_COUNT_W-1:0] slot_count;

  // RAM port
  logic                          ram_en;
  logic                          ram_we;
  logic       [QUEUE_ADDR_W-1:0] ram_addr;
  queue_rec_t                    ram_rdata;
  logic                          read_r;
  logic                          rd_valid_r;
  queue_rec_t                    rd_rec_r;

  // Assemble the record of both types
  always_comb begin
    arrival             = '0;
    arrival.status      = i_wr_x.status;
    arrival.basis       = i_wr_x.basis;
    arrival.raw_parity  = i_wr_x.raw_parity || i_wr_z.raw_parity;
    arrival.events_x    = i_wr_x.events;
    arrival.events_z    = i_wr_z.events;
    arrival.time_code_x = i_wr_x.time_code;
    arrival.time_code_z = i_wr_z.time_code;
    arrival.data_leak   = i_wr_x.data_leak;
    arrival.data_erase  = i_wr_x.data_erase;
  end

  // Judge an arrival against the rounds still held after this cycle's release
  assign depth_released = i_release ? depth_r - DEPTH_W'(i_release_count) : depth_r;
  assign held           = depth_released + DEPTH_W'(slot_count);
  assign overflow       = i_run && i_wr_valid && (held >= CAPACITY);
  assign push           = i_run && i_wr_valid && !overflow;

  // Hold arrivals while reads take the port, which a read never waits for
  assign slots_rst_n    = i_rst_n && i_run;

  amb_fifo #(
      .WIDTH     (QUEUE_REC_W),
      .DEPTH     (WRITE_SLOTS),
      .INPUT_HOLD(1'b0)
  ) u_slots (
      .i_clk  (i_clk),
      .i_rst_n(slots_rst_n),
      .i_valid(push),
      .o_ready(slot_ready),
      .i_data (arrival),
      .o_valid(slot_valid),
      .i_ready(drain),
      .o_data (slot_head),
      .o_count(slot_count)
  );

  assign drain = slot_valid && !i_rd_valid;

  // Share the port, reads first
  always_comb begin
    ram_en   = 1'b0;
    ram_we   = 1'b0;
    ram_addr = tail_r;
    if (i_rd_valid) begin
      ram_en   = 1'b1;
      ram_addr = head_r + i_rd_offset;
    end else if (drain) begin
      ram_en = 1'b1;
      ram_we = 1'b1;
    end
  end

  amb_ram_1p #(
      .WORDS(QUEUE_ROUNDS),
      .WIDTH(QUEUE_REC_W)
  ) u_records (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(slot_head),
      .i_wmask('1),
      .o_rdata(ram_rdata)
  );

  // Register read data before it leaves
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r     <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      read_r     <= i_rd_valid && i_run;
      rd_valid_r <= read_r && i_run;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_r) begin
      rd_rec_r <= ram_rdata;
    end
  end

  // Move the pointers
  always_comb begin
    head_nxt         = head_r;
    tail_nxt         = tail_r;
    depth_nxt        = depth_released;
    newest_final_nxt = newest_final_r;
    if (i_release) begin
      head_nxt = head_r + QUEUE_ADDR_W'(i_release_count);
      if (depth_released == '0) begin
        newest_final_nxt = 1'b0;
      end
    end
    if (drain) begin
      tail_nxt         = tail_r + 1'b1;
      depth_nxt        = depth_released + 1'b1;
      newest_final_nxt = (slot_head.status == ROUND_FINAL);
    end
    if (!i_run) begin
      head_nxt         = '0;
      tail_nxt         = '0;
      depth_nxt        = '0;
      newest_final_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r         <= '0;
      tail_r         <= '0;
      depth_r        <= '0;
      newest_final_r <= 1'b0;
      overflow_r     <= 1'b0;
    end else begin
      head_r         <= head_nxt;
      tail_r         <= tail_nxt;
      depth_r        <= depth_nxt;
      newest_final_r <= newest_final_nxt;
      overflow_r     <= overflow;
    end
  end

  assign o_rd_valid     = rd_valid_r;
  assign o_rd_rec       = rd_rec_r;
  assign o_depth        = depth_r;
  assign o_newest_final = newest_final_r;
  assign o_overflow     = overflow_r;

  // Assertions
`ifndef SYNTHESIS
  a_slot_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> slot_ready)
  else $error("write buffer full, reads held the port too long");

  a_read_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    i_rd_valid |-> DEPTH_W'(i_rd_offset) < depth_r)
  else $error("read at offset %0d with %0d held", i_rd_offset, depth_r);

  a_release_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
    i_release |-> DEPTH_W'(i_release_count) <= depth_r)
  else $error("release of %0d with %0d held", i_release_count, depth_r);

  a_depth_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) depth_r + DEPTH_W'(slot_count) <= CAPACITY)
  else $error("more than %0d rounds held", QUEUE_ROUNDS);

  a_pointers_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    tail_r == head_r + QUEUE_ADDR_W'(depth_r))
  else $error("queue pointers disagree with the depth");

  a_types_agree :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_valid |-> i_wr_x.status == i_wr_z.status && i_wr_x.basis == i_wr_z.basis
    && i_wr_x.data_leak == i_wr_z.data_leak && i_wr_x.data_erase == i_wr_z.data_erase
    && !(i_wr_x.raw_parity && i_wr_z.raw_parity))
  else $error("X and Z records of one round disagree");

  logic hot_weights_ok;

  always_comb begin
    hot_weights_ok = 1'b1;
    for (int a = 0; a < MAX_ANC; a++) begin
      if ((i_wr_x.hot[a] && i_wr_x.time_code[a] != CODE_ERASED)
          || (i_wr_z.hot[a] && i_wr_z.time_code[a] != CODE_ERASED)) begin
        hot_weights_ok = 1'b0;
      end
    end
  end

  a_hot_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> hot_weights_ok)
  else $error("hot ancilla with a nonzero time weight");

  a_read_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run) i_rd_valid |-> ##2 o_rd_valid)
  else $error("read data late");

  a_control_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_run, i_wr_valid, i_rd_valid, i_release}
  ))
  else $error("queue control is unknown");
`endif

endmodule
