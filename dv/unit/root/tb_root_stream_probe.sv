// Root table stream recorder

`ifdef ROOT_STREAM_RECORD

`timescale 1ns / 1ps

module tb_root_stream_probe
  import amb_pkg::EPOCH_W, amb_pkg::NODE_W, amb_pkg::SLOT_W;
#(
    parameter int unsigned LANES       = 4,
    parameter int unsigned ADDR_W      = NODE_W,
    parameter int unsigned BANKS       = 4,
    parameter int unsigned BANK_ADDR_W = 9
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic [    EPOCH_W-1:0]             i_epoch,
    input logic [     ADDR_W-1:0]             i_cluster_cap,
    input logic                               i_flush,
    input logic                               i_clear_valid,
    input logic [BANK_ADDR_W-1:0]             i_clear_word,
    input logic                               i_scrub_valid,
    input logic [BANK_ADDR_W-1:0]             i_scrub_word,
    input logic [    EPOCH_W-1:0]             i_scrub_epoch,
    input logic [      BANKS-1:0]             i_set_valid,
    input logic [      BANKS-1:0][ADDR_W-1:0] i_set_node,
    input logic                               i_req_valid,
    input logic                               o_req_ready,
    input logic [      LANES-1:0]             i_req_lane,
    input logic [      LANES-1:0]             i_req_query,
    input logic [      LANES-1:0][ADDR_W-1:0] i_req_u,
    input logic [      LANES-1:0][ADDR_W-1:0] i_req_v,
    input logic [      LANES-1:0][SLOT_W-1:0] i_req_slot,
    input logic                               o_idle
);

  int                        fd;
  int unsigned               cycle;
  int unsigned               requests;
  logic                      in_reset;
  logic                      known;
  logic        [EPOCH_W-1:0] epoch_seen;
  logic        [ ADDR_W-1:0] cap_seen;
  string                     line;

  // Open the stream file
  initial begin
    string path;
    if (!$value$plusargs("root_stream=%s", path)) begin
      $fatal(1, "stream probe: no +root_stream= file given");
    end
    fd = $fopen(path, "w");
    if (fd == 0) begin
      $fatal(1, "stream probe: cannot open %s", path);
    end
    $fdisplay(fd, "# lanes %0d", LANES);
    cycle    = 0;
    requests = 0;
    in_reset = 1'b1;
    known    = 1'b0;
  end

  // Record every input that a replay needs, in port order within a cycle
  always @(posedge i_clk) begin
    cycle <= cycle + 1;
    if (!i_rst_n) begin
      if (!in_reset) begin
        $fdisplay(fd, "Y %0d", cycle);
      end
      in_reset = 1'b1;
    end else begin
      if (in_reset) begin
        $fdisplay(fd, "Z %0d", cycle);
        in_reset = 1'b0;
        known    = 1'b0;
      end
      if (!known || i_epoch != epoch_seen) begin
        $fdisplay(fd, "E %0d %0d %0d", cycle, i_epoch, o_idle);
      end
      if (!known || i_cluster_cap != cap_seen) begin
        $fdisplay(fd, "K %0d %0d %0d", cycle, i_cluster_cap, o_idle);
      end
      known      = 1'b1;
      epoch_seen = i_epoch;
      cap_seen   = i_cluster_cap;
      if (i_flush) begin
        $fdisplay(fd, "F %0d %0d", cycle, o_idle);
      end
      if (i_clear_valid) begin
        $fdisplay(fd, "C %0d %0d %0d", cycle, i_clear_word, o_idle);
      end
      if (i_scrub_valid) begin
        $fdisplay(fd, "S %0d %0d %0d %0d", cycle, i_scrub_word, i_scrub_epoch, o_idle);
      end
      if (i_set_valid != '0) begin
        line = $sformatf("D %0d %0d", cycle, o_idle);
        for (int bank = 0; bank < BANKS; bank++) begin
          line = {line, $sformatf(" %0d %0d", i_set_valid[bank], i_set_node[bank])};
        end
        $fdisplay(fd, "%s", line);
      end
      if (i_req_valid && o_req_ready) begin
        line = $sformatf("R %0d", cycle);
        for (int lane = 0; lane < LANES; lane++) begin
          line = {
            line,
            $sformatf(
                " %0d %0d %0d %0d %0d",
                i_req_lane[lane],
                i_req_query[lane],
                i_req_u[lane],
                i_req_v[lane],
                i_req_slot[lane]
            )
          };
        end
        $fdisplay(fd, "%s", line);
        requests++;
      end
    end
  end

  final begin
    $fdisplay(fd, "X %0d %0d", cycle, requests);
    $fclose(fd);
  end

endmodule

bind amb_root tb_root_stream_probe #(
    .LANES      (LANES),
    .ADDR_W     (ADDR_W),
    .BANKS      (BANKS),
    .BANK_ADDR_W(BANK_ADDR_W)
) u_stream_probe (
    .i_clk        (i_clk),
    .i_rst_n      (i_rst_n),
    .i_epoch      (i_epoch),
    .i_cluster_cap(i_cluster_cap),
    .i_flush      (i_flush),
    .i_clear_valid(i_clear_valid),
    .i_clear_word (i_clear_word),
    .i_scrub_valid(i_scrub_valid),
    .i_scrub_word (i_scrub_word),
    .i_scrub_epoch(i_scrub_epoch),
    .i_set_valid  (i_set_valid),
    .i_set_node   (i_set_node),
    .i_req_valid  (i_req_valid),
    .o_req_ready  (o_req_ready),
    .i_req_lane   (i_req_lane),
    .i_req_query  (i_req_query),
    .i_req_u      (i_req_u),
    .i_req_v      (i_req_v),
    .i_req_slot   (i_req_slot),
    .o_idle       (o_idle)
);

`endif
