// Marks of correlated decoding

module amb_mark
  import amb_pkg::DIST_W, amb_pkg::LAYER_W, amb_pkg::NODE_W, amb_pkg::NODE_COUNT, amb_pkg::NODE_ENTRY_W;
  import amb_pkg::mark_t, amb_pkg::mark_status_t;
  import amb_pkg::stab_type_e, amb_pkg::TYPE_X;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned ENTRY_W     = NODE_ENTRY_W
) (
    input  logic                                                    i_clk,
    input  logic                                                    i_rst_n,
    input  logic                                                    i_flush,
    input  logic         [ DIST_W-1:0]                              i_distance,
    input  logic                                                    i_launch,
    input  logic                                                    i_enable,
    input  logic         [LAYER_W-1:0]                              i_layers,
    input  logic                                                    i_bottom_open,
    input  logic                                                    i_mark_valid,
    input  mark_t                                                   i_mark,
    input  logic                                                    i_marks_end,
    input  logic                                                    i_apply,
    output logic                                                    o_landed,
    output mark_status_t                                            o_status,
    output logic         [  BANKS-1:0][ PORTS-1:0]                  o_acc_en,
    output logic         [  BANKS-1:0][ PORTS-1:0]                  o_acc_we,
    output logic         [  BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] o_acc_word,
    output logic         [  BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] o_acc_wdata,
    input  logic         [  BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] i_acc_rdata,
    output logic         [  BANKS-1:0]                              o_node_valid,
    output logic         [  BANKS-1:0][NODE_W-1:0]                  o_node_addr
);

  logic  pending;
  logic  fetch;
  mark_t list_mark;
  logic  ended;
  logic  idle;

  amb_mark_list u_list (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_flush      (i_flush),
      .i_launch     (i_launch),
      .i_enable     (i_enable),
      .i_layers     (i_layers),
      .i_bottom_open(i_bottom_open),
      .i_mark_valid (i_mark_valid),
      .i_mark       (i_mark),
      .i_marks_end  (i_marks_end),
      .o_pending    (pending),
      .i_fetch      (fetch),
      .o_mark       (list_mark),
      .o_ended      (ended),
      .o_status     (o_status)
  );

  amb_mark_write #(
      .TYPE(TYPE)
  ) u_write (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_flush || i_launch),
      .i_distance  (i_distance),
      .i_apply     (i_apply),
      .i_pending   (pending),
      .o_fetch     (fetch),
      .i_mark      (list_mark),
      .o_acc_en    (o_acc_en),
      .o_acc_we    (o_acc_we),
      .o_acc_word  (o_acc_word),
      .o_acc_wdata (o_acc_wdata),
      .i_acc_rdata (i_acc_rdata),
      .o_node_valid(o_node_valid),
      .o_node_addr (o_node_addr),
      .o_idle      (idle)
  );

  // Every accepted mark is written once the list is drained or overflowed and the writes are out
  assign o_landed = ended && !pending && idle;

  // Assertions
`ifndef SYNTHESIS
  a_landed_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      o_landed && !i_launch && !i_flush |=> o_landed)
  else $error("marks landed, then not landed within the window");
`endif

endmodule
