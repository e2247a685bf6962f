// Four instances on one APB bus

`timescale 1ns / 1ps

module tb_quad;
  import tb_pkg::*;

  localparam int INSTANCES = 4;
  localparam real PCLK_PERIOD = 40.0;
  localparam real PCLK_OFFSET = 3.1;
  localparam real CLK_PERIOD[INSTANCES] = '{12.5, 12.47, 12.53, 12.44};
  localparam string PREFIXES[INSTANCES] = '{"i0_", "i1_", "i2_", "i3_"};

  logic                       pclk = 1'b0;
  logic                       presetn = 1'b0;

  // Shared APB bus
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [         13:0]       paddr;
  logic [         31:0]       pwdata;
  logic [          3:0]       pstrb;
  logic [          2:0]       pprot;
  logic [         31:0]       prdata;
  logic                       pready;
  logic                       pslverr;

  // Instance side of the decoder and the master's ports
  logic [INSTANCES-1:0]       clk;
  logic [INSTANCES-1:0]       rst_n;
  logic [INSTANCES-1:0]       slave_psel;
  logic [INSTANCES-1:0][31:0] slave_prdata;
  logic [INSTANCES-1:0]       slave_pready;
  logic [INSTANCES-1:0]       slave_pslverr;
  logic [INSTANCES-1:0]       apb_req;
  logic [INSTANCES-1:0]       apb_write;
  logic [INSTANCES-1:0][11:0] apb_addr;
  logic [INSTANCES-1:0][31:0] apb_wdata;
  logic [INSTANCES-1:0][ 3:0] apb_strb;
  logic [INSTANCES-1:0][ 1:0] apb_start;
  logic [INSTANCES-1:0]       apb_done;
  logic [INSTANCES-1:0][31:0] apb_rdata;
  logic [INSTANCES-1:0]       apb_slverr;
  logic [INSTANCES-1:0]       apb_aborted;
  logic [INSTANCES-1:0]       apb_in_access;
  logic [INSTANCES-1:0]       finished;

  initial begin
    #(PCLK_OFFSET);
    forever #(PCLK_PERIOD / 2) pclk = ~pclk;
  end

  initial begin
    repeat (6) @(posedge pclk);
    presetn <= 1'b1;
  end

  // Decode the instance from address bits 13:12
  always_comb begin
    for (int i = 0; i < INSTANCES; i++) slave_psel[i] = psel && paddr[13:12] == 2'(i);
    prdata  = slave_prdata[paddr[13:12]];
    pready  = slave_pready[paddr[13:12]];
    pslverr = slave_pslverr[paddr[13:12]];
  end

  tb_apb_master #(
      .PORTS (INSTANCES),
      .ADDR_W(14)
  ) apb (
      .pclk       (pclk),
      .presetn    (presetn),
      .psel       (psel),
      .penable    (penable),
      .pwrite     (pwrite),
      .paddr      (paddr),
      .pwdata     (pwdata),
      .pstrb      (pstrb),
      .pprot      (pprot),
      .prdata     (prdata),
      .pready     (pready),
      .pslverr    (pslverr),
      .core_rst_n (rst_n),
      .req        (apb_req),
      .req_write  (apb_write),
      .req_addr   (apb_addr),
      .req_wdata  (apb_wdata),
      .req_strb   (apb_strb),
      .req_start  (apb_start),
      .done       (apb_done),
      .rsp_rdata  (apb_rdata),
      .rsp_slverr (apb_slverr),
      .rsp_aborted(apb_aborted),
      .in_access  (apb_in_access)
  );

  for (genvar i = 0; i < INSTANCES; i++) begin : lane
    logic        s_tvalid;
    logic        s_tready;
    logic [31:0] s_tdata;
    logic        s_tlast;
    logic        tinj_req;
    logic        tinj_grant;
    logic [ 2:0] throttle_level;
    logic        stall;
    logic [ 2:0] stall_reason;
    logic        patch_lost;
    logic        ff_req_valid;
    logic        ff_req_ready;
    logic [31:0] ff_req_round;
    logic        ff_req_basis;
    logic        ff_req_raw;
    logic [ 7:0] ff_req_tag;
    logic        ff_rsp_valid;
    logic        ff_rsp_ready;
    logic [ 7:0] ff_rsp_tag;
    logic        ff_rsp_outcome;
    logic [ 1:0] ff_rsp_status;
    logic        trace_x_valid;
    logic [ 1:0] trace_x_kind;
    logic [31:0] trace_x_round;
    logic [ 6:0] trace_x_index;
    logic [ 3:0] trace_x_gen;
    logic [ 1:0] trace_x_marks;
    logic        trace_z_valid;
    logic [ 1:0] trace_z_kind;
    logic [31:0] trace_z_round;
    logic [ 6:0] trace_z_index;
    logic [ 3:0] trace_z_gen;
    logic [ 1:0] trace_z_marks;
    logic        irq;
    logic        apb_reset_unused;
    logic        core_clk = 1'b0;

    always #(CLK_PERIOD[i] / 2) core_clk = ~core_clk;
    assign clk[i] = core_clk;

    amb_qec dut (
        .i_clk           (clk[i]),
        .i_rst_n         (rst_n[i]),
        .i_pclk          (pclk),
        .i_presetn       (presetn),
        .i_psel          (slave_psel[i]),
        .i_penable       (penable),
        .i_pwrite        (pwrite),
        .i_paddr         (paddr[11:0]),
        .i_pwdata        (pwdata),
        .i_pstrb         (pstrb),
        .i_pprot         (pprot),
        .o_prdata        (slave_prdata[i]),
        .o_pready        (slave_pready[i]),
        .o_pslverr       (slave_pslverr[i]),
        .i_s_tvalid      (s_tvalid),
        .o_s_tready      (s_tready),
        .i_s_tdata       (s_tdata),
        .i_s_tlast       (s_tlast),
        .i_tinj_req      (tinj_req),
        .o_tinj_grant    (tinj_grant),
        .o_throttle_level(throttle_level),
        .o_stall         (stall),
        .o_stall_reason  (stall_reason),
        .o_patch_lost    (patch_lost),
        .i_ff_req_valid  (ff_req_valid),
        .o_ff_req_ready  (ff_req_ready),
        .i_ff_req_round  (ff_req_round),
        .i_ff_req_basis  (ff_req_basis),
        .i_ff_req_raw    (ff_req_raw),
        .i_ff_req_tag    (ff_req_tag),
        .o_ff_rsp_valid  (ff_rsp_valid),
        .i_ff_rsp_ready  (ff_rsp_ready),
        .o_ff_rsp_tag    (ff_rsp_tag),
        .o_ff_rsp_outcome(ff_rsp_outcome),
        .o_ff_rsp_status (ff_rsp_status),
        .o_trace_x_valid (trace_x_valid),
        .o_trace_x_kind  (trace_x_kind),
        .o_trace_x_round (trace_x_round),
        .o_trace_x_index (trace_x_index),
        .o_trace_x_gen   (trace_x_gen),
        .o_trace_x_marks (trace_x_marks),
        .o_trace_z_valid (trace_z_valid),
        .o_trace_z_kind  (trace_z_kind),
        .o_trace_z_round (trace_z_round),
        .o_trace_z_index (trace_z_index),
        .o_trace_z_gen   (trace_z_gen),
        .o_trace_z_marks (trace_z_marks),
        .o_irq           (irq)
    );

    tb_env #(
        .PREFIX(PREFIXES[i])
    ) env (
        .clk           (clk[i]),
        .pclk          (pclk),
        .presetn       (presetn),
        .rst_n         (rst_n[i]),
        .apb_reset_req (apb_reset_unused),
        .s_tvalid      (s_tvalid),
        .s_tready      (s_tready),
        .s_tdata       (s_tdata),
        .s_tlast       (s_tlast),
        .tinj_req      (tinj_req),
        .tinj_grant    (tinj_grant),
        .throttle_level(throttle_level),
        .stall         (stall),
        .stall_reason  (stall_reason),
        .patch_lost    (patch_lost),
        .ff_req_valid  (ff_req_valid),
        .ff_req_ready  (ff_req_ready),
        .ff_req_round  (ff_req_round),
        .ff_req_basis  (ff_req_basis),
        .ff_req_raw    (ff_req_raw),
        .ff_req_tag    (ff_req_tag),
        .ff_rsp_valid  (ff_rsp_valid),
        .ff_rsp_ready  (ff_rsp_ready),
        .ff_rsp_tag    (ff_rsp_tag),
        .ff_rsp_outcome(ff_rsp_outcome),
        .ff_rsp_status (ff_rsp_status),
        .trace_x_valid (trace_x_valid),
        .trace_x_kind  (trace_x_kind),
        .trace_x_round (trace_x_round),
        .trace_x_index (trace_x_index),
        .trace_x_gen   (trace_x_gen),
        .trace_x_marks (trace_x_marks),
        .trace_z_valid (trace_z_valid),
        .trace_z_kind  (trace_z_kind),
        .trace_z_round (trace_z_round),
        .trace_z_index (trace_z_index),
        .trace_z_gen   (trace_z_gen),
        .trace_z_marks (trace_z_marks),
        .irq           (irq),
        .bus_pready    (slave_pready[i]),
        .bus_pslverr   (slave_pslverr[i]),
        .apb_req       (apb_req[i]),
        .apb_write     (apb_write[i]),
        .apb_addr      (apb_addr[i]),
        .apb_wdata     (apb_wdata[i]),
        .apb_strb      (apb_strb[i]),
        .apb_start     (apb_start[i]),
        .apb_done      (apb_done[i]),
        .apb_rdata     (apb_rdata[i]),
        .apb_slverr    (apb_slverr[i]),
        .apb_aborted   (apb_aborted[i]),
        .apb_in_access (apb_in_access[i]),
        .finished      (finished[i])
    );
  end

  // Verdict
  initial begin
    longint limit_us;
    if (!$value$plusargs("limit_us=%d", limit_us)) limit_us = 20000;
    fork
      wait (&finished === 1'b1);
      repeat (limit_us) #1000;
    join_any
    if (&finished !== 1'b1) begin
      error("tb_quad", $sformatf("time limit of %0d us reached, finished %b", limit_us, finished));
    end
    if (error_count == 0) begin
      $display("PASS tb_quad");
    end else begin
      $display("FAIL tb_quad: %0d errors", error_count);
    end
    $finish;
  end

endmodule
