// Committed correction ring of one type

module amb_window_ring
  import amb_pkg::*;
#(
    localparam int unsigned RING_WORDS   = NODE_COUNT,
    localparam int unsigned RING_ADDR_W  = $clog2(RING_WORDS),
    localparam int unsigned RING_COUNT_W = $clog2(RING_WORDS + 1),
    localparam int unsigned CORR_W       = $bits(correction_t)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_clear,
    input  logic         [ DIST_W-1:0] i_distance,
    input  logic                       i_launch,
    input  logic                       i_final_window,
    input  logic                       i_collect,
    input  logic                       i_corr_valid,
    output logic                       o_corr_ready,
    input  correction_t                i_corr,
    output logic         [MAX_ANC-1:0] o_carry,
    input  logic                       i_commit,
    input  logic         [ROUND_W-1:0] i_first_round,
    input  logic                       i_marker,
    input  logic         [LAYER_W-1:0] i_marker_count,
    input  logic         [  GEN_W-1:0] i_marker_generation,
    input  mark_status_t               i_marker_marks,
    output logic                       o_idle,
    output logic                       o_trace_valid,
    output trace_t                     o_trace
);

  localparam logic [RING_ADDR_W-1:0] LAST_ADDR = RING_ADDR_W'(RING_WORDS - 1);
  localparam logic [RING_COUNT_W-1:0] FULL = RING_COUNT_W'(RING_WORDS);

  logic        [     LAYER_W-1:0] commit_layers;
  logic        [     LAYER_W-1:0] carry_layer;
  logic                           accept;
  logic                           keep;
  logic                           issue;

  logic        [ RING_ADDR_W-1:0] write_addr_r;
  logic        [ RING_ADDR_W-1:0] write_addr_nxt;
  logic        [ RING_ADDR_W-1:0] window_addr_r;
  logic        [ RING_ADDR_W-1:0] window_addr_nxt;
  logic        [ RING_ADDR_W-1:0] read_addr_r;
  logic        [ RING_ADDR_W-1:0] read_addr_nxt;
  logic        [RING_COUNT_W-1:0] used_r;
  logic        [RING_COUNT_W-1:0] used_nxt;
  logic        [RING_COUNT_W-1:0] window_count_r;
  logic        [RING_COUNT_W-1:0] window_count_nxt;
  logic        [RING_COUNT_W-1:0] committed_r;
  logic        [RING_COUNT_W-1:0] committed_nxt;
  logic        [     MAX_ANC-1:0] carry_r;
  logic        [     MAX_ANC-1:0] carry_nxt;

  logic                           read_valid_r;
  logic                           data_valid_r;
  correction_t                    read_data;
  correction_t                    data_r;
  logic                           trace_valid_r;
  logic                           trace_valid_nxt;
  trace_t                         trace_r;
  trace_t                         trace_nxt;
  logic        [      CORR_W-1:0] unused_port_a_data;

  assign commit_layers = LAYER_W'(i_distance);
  assign carry_layer   = commit_layers - 1'b1;

  // Keep only the commit region, which is every layer of the final window
  assign o_corr_ready  = i_collect && (used_r != FULL);
  assign accept        = i_corr_valid && o_corr_ready;
  assign keep          = i_final_window || (i_corr.layer < commit_layers);

  // Committed entries keep leaving when the run ends, so a committed window always gets its marker
  assign issue         = (committed_r != '0);

  amb_ram_2p #(
      .WORDS(RING_WORDS),
      .WIDTH(CORR_W)
  ) u_ring (
      .i_clk    (i_clk),
      .i_a_en   (accept && keep && !i_clear),
      .i_a_we   (1'b1),
      .i_a_addr (write_addr_r),
      .i_a_wdata(i_corr),
      .i_a_wmask({CORR_W{1'b1}}),
      .o_a_rdata(unused_port_a_data),
      .i_b_en   (issue),
      .i_b_we   (1'b0),
      .i_b_addr (read_addr_r),
      .i_b_wdata('0),
      .i_b_wmask('0),
      .o_b_rdata(read_data)
  );

  // Step the pointers and counts
  always_comb begin
    write_addr_nxt   = write_addr_r;
    window_addr_nxt  = window_addr_r;
    read_addr_nxt    = read_addr_r;
    used_nxt         = used_r;
    window_count_nxt = window_count_r;
    committed_nxt    = committed_r;
    carry_nxt        = carry_r;

    if (i_launch) begin
      window_count_nxt = '0;
      carry_nxt        = '0;
    end

    if (accept && keep) begin
      write_addr_nxt   = (write_addr_r == LAST_ADDR) ? '0 : write_addr_r + 1'b1;
      window_count_nxt = window_count_r + 1'b1;
    end
    if (accept && !i_final_window && i_corr.kind == CORR_TIME && i_corr.layer == carry_layer) begin
      carry_nxt = carry_r ^ (MAX_ANC'(1) << i_corr.index);
    end

    if (issue) begin
      read_addr_nxt = (read_addr_r == LAST_ADDR) ? '0 : read_addr_r + 1'b1;
    end
    if (accept && keep && !issue) begin
      used_nxt = used_r + 1'b1;
    end else if (issue && !(accept && keep)) begin
      used_nxt = used_r - 1'b1;
    end

    if (i_commit) begin
      committed_nxt    = committed_r + window_count_r - RING_COUNT_W'(issue);
      window_count_nxt = '0;
      window_addr_nxt  = write_addr_r;
    end else if (issue) begin
      committed_nxt = committed_r - 1'b1;
    end

    // Drop only the entries of the window that has not committed
    if (i_clear) begin
      write_addr_nxt   = window_addr_r;
      used_nxt         = committed_nxt;
      window_count_nxt = '0;
      carry_nxt        = '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_addr_r   <= '0;
      window_addr_r  <= '0;
      read_addr_r    <= '0;
      used_r         <= '0;
      window_count_r <= '0;
      committed_r    <= '0;
      carry_r        <= '0;
    end else begin
      write_addr_r   <= write_addr_nxt;
      window_addr_r  <= window_addr_nxt;
      read_addr_r    <= read_addr_nxt;
      used_r         <= used_nxt;
      window_count_r <= window_count_nxt;
      committed_r    <= committed_nxt;
      carry_r        <= carry_nxt;
    end
  end

  assign o_carry = carry_r;

  // Register the read data before adding the window's first round
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
      data_valid_r <= 1'b0;
    end else begin
      read_valid_r <= issue;
      data_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      data_r <= read_data;
    end
  end

  // Drive the trace entry
  always_comb begin
    trace_valid_nxt = 1'b0;
    trace_nxt       = trace_r;
    if (data_valid_r) begin
      trace_valid_nxt      = 1'b1;
      trace_nxt.kind       = data_r.kind;
      trace_nxt.round      = i_first_round + ROUND_W'(data_r.layer);
      trace_nxt.index      = data_r.index;
      trace_nxt.marks      = '0;
      trace_nxt.generation = '0;
    end else if (i_marker) begin
      trace_valid_nxt      = 1'b1;
      trace_nxt.kind       = CORR_MARKER;
      trace_nxt.round      = i_first_round;
      trace_nxt.index      = DATA_W'(i_marker_count);
      trace_nxt.marks      = i_marker_marks;
      trace_nxt.generation = i_marker_generation;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trace_valid_r <= 1'b0;
      trace_r       <= '0;
    end else begin
      trace_valid_r <= trace_valid_nxt;
      trace_r       <= trace_nxt;
    end
  end

  assign o_trace_valid = trace_valid_r;
  assign o_trace       = trace_r;
  assign o_idle        = (committed_r == '0) && !read_valid_r && !data_valid_r;

  // Assertions
`ifndef SYNTHESIS
  a_used_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r <= FULL)
  else $error("correction ring count %0d above its size", used_r);

  a_committed_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) committed_r + window_count_r <= used_r)
  else $error("correction ring holds fewer entries than its windows");

  a_corr_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid |-> i_corr.kind inside {CORR_SPACE, CORR_TIME})
  else $error("decoder correction of kind %0d", i_corr.kind);

  a_corr_collect :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_corr_valid |-> i_collect)
  else $error("decoder correction outside the window's decode");

  a_corr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_corr_valid && !o_corr_ready && i_collect && !i_clear
        |=> i_clear || (i_corr_valid && i_corr == $past(
      i_corr
  )))
  else $error("decoder correction dropped or changed while refused");

  a_marker_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker |-> !data_valid_r)
  else $error("marker collides with a correction");

  a_commit_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |-> !accept)
  else $error("correction accepted in the commit cycle");
`endif

endmodule
