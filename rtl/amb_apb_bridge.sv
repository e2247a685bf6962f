// APB4 slave and register crossing

module amb_apb_bridge
  import amb_pkg::*;
#(
    localparam int unsigned WORD_ADDR_LSB = 2
) (
    input  logic                              i_pclk,
    input  logic                              i_presetn,
    input  logic                              i_psel,
    input  logic                              i_penable,
    input  logic                              i_pwrite,
    input  logic [            APB_ADDR_W-1:0] i_paddr,
    input  logic [            APB_DATA_W-1:0] i_pwdata,
    input  logic [            APB_STRB_W-1:0] i_pstrb,
    output logic [            APB_DATA_W-1:0] o_prdata,
    output logic                              o_pready,
    output logic                              o_pslverr,
    output logic                              o_irq,
    output logic                              o_req,
    output logic [APB_ADDR_W-1:WORD_ADDR_LSB] o_addr,
    output logic                              o_write,
    output logic [            APB_DATA_W-1:0] o_wdata,
    output logic [            APB_STRB_W-1:0] o_strb,
    input  logic                              i_ack,
    input  logic [            APB_DATA_W-1:0] i_rdata,
    input  logic                              i_error,
    input  logic                              i_core_ready,
    input  logic                              i_irq
);

  logic                              ack_sync;
  logic                              core_ready_sync;
  logic                              irq_sync;
  logic                              transfer;
  logic                              load;
  logic                              req_r;
  logic                              req_nxt;
  logic                              pready_r;
  logic                              pready_nxt;
  logic                              pslverr_r;
  logic                              pslverr_nxt;
  logic [            APB_DATA_W-1:0] prdata_r;
  logic [            APB_DATA_W-1:0] prdata_nxt;
  logic [APB_ADDR_W-1:WORD_ADDR_LSB] addr_r;
  logic                              write_r;
  logic [            APB_DATA_W-1:0] wdata_r;
  logic [            APB_STRB_W-1:0] strb_r;
  logic                              unused_byte_offset;

  assign unused_byte_offset = ^i_paddr[WORD_ADDR_LSB-1:0];

  // Synchronize the core side
  // Acknowledge and ready reset to 1 so that no access starts before both show the core's
  // real state, which keeps an access after an APB reset waiting instead of failing.
  amb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .i_d    (i_ack),
      .o_q    (ack_sync)
  );

  amb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_core_ready_sync (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .i_d    (i_core_ready),
      .o_q    (core_ready_sync)
  );

  amb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b0)
  ) u_irq_sync (
      .i_clk  (i_pclk),
      .i_rst_n(i_presetn),
      .i_d    (i_irq),
      .o_q    (irq_sync)
  );

  // Find a transfer that is not completing in this cycle
  assign transfer = i_psel && !(i_penable && pready_r);

  // Step the handshake
  // Read data and error are taken without a synchronizer. The core loads them on the edge that
  // raises its acknowledge and holds them until the request falls, and they are taken two i_pclk
  // cycles after the acknowledge reaches its synchronizer, so the constraints bound their delay.
  always_comb begin
    req_nxt     = req_r;
    load        = 1'b0;
    pready_nxt  = 1'b0;
    pslverr_nxt = 1'b0;
    prdata_nxt  = '0;
    if (req_r) begin
      if (!core_ready_sync) begin
        req_nxt     = 1'b0;
        pready_nxt  = 1'b1;
        pslverr_nxt = 1'b1;
      end else if (ack_sync) begin
        req_nxt     = 1'b0;
        pready_nxt  = 1'b1;
        pslverr_nxt = i_error;
        prdata_nxt  = i_rdata;
      end
    end else if (transfer) begin
      if (!core_ready_sync) begin
        pready_nxt  = 1'b1;
        pslverr_nxt = 1'b1;
      end else if (!ack_sync) begin
        req_nxt = 1'b1;
        load    = 1'b1;
      end
    end
  end

  always_ff @(posedge i_pclk) begin
    if (!i_presetn) begin
      req_r     <= 1'b0;
      pready_r  <= 1'b1;
      pslverr_r <= 1'b0;
      prdata_r  <= '0;
    end else begin
      req_r     <= req_nxt;
      pready_r  <= pready_nxt;
      pslverr_r <= pslverr_nxt;
      prdata_r  <= prdata_nxt;
    end
  end

  // Hold the access for the core
  // These registers load on the edge that raises the request, and the core takes them two i_clk
  // cycles after the request reaches its synchronizer, so the constraints bound their delay.
  // They have no reset on purpose, so that an APB reset cannot change the address or data of an
  // access that the core may still be carrying out.
  always_ff @(posedge i_pclk) begin
    if (i_presetn && load) begin
      addr_r  <= i_paddr[APB_ADDR_W-1:WORD_ADDR_LSB];
      write_r <= i_pwrite;
      wdata_r <= i_pwdata;
      strb_r  <= i_pstrb;
    end
  end

  assign o_prdata  = prdata_r;
  assign o_pready  = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_irq     = irq_sync;
  assign o_req     = req_r;
  assign o_addr    = addr_r;
  assign o_write   = write_r;
  assign o_wdata   = wdata_r;
  assign o_strb    = strb_r;

  // Assertions
`ifndef SYNTHESIS
  a_start_only_when_idle :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) $rose(req_r) |-> $past(!ack_sync))
  else $error("request raised while the acknowledge was high");

  a_held_while_requested :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) req_r && $past(
      req_r
  ) |-> $stable(
      addr_r
  ) && $stable(
      write_r
  ) && $stable(
      wdata_r
  ) && $stable(
      strb_r
  ))
  else $error("access changed while requested");

  a_ready_is_a_pulse :
  assert property (@(posedge i_pclk) disable iff (!i_presetn)
      i_presetn && pready_r && i_psel && i_penable |=> !pready_r)
  else $error("ready held past the end of a transfer");

  a_error_only_with_ready :
  assert property (@(posedge i_pclk) disable iff (!i_presetn) pslverr_r |-> pready_r)
  else $error("error without ready");
`endif

endmodule
