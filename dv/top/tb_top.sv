// Ambert-QEC top-level testbench

`timescale 1ns / 1ps

module tb_top;
  import tb_pkg::*;

  localparam real CLK_PERIOD = 12.5;
  localparam real PCLK_PERIOD = 40.0;
  localparam real PCLK_OFFSET = 3.1;

  logic        clk = 1'b0;
  logic        pclk = 1'b0;
  real         pclk_period = PCLK_PERIOD;
  logic        rst_n;
  logic        presetn_pulse = 1'b0;
  logic        apb_reset_req;
  logic        presetn;

  // APB bus
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        apb_req;
  logic        apb_write;
  logic [11:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [ 3:0] apb_strb;
  logic [ 1:0] apb_start;
  logic        apb_done;
  logic [31:0] apb_rdata;
  logic        apb_slverr;
  logic        apb_aborted;
  logic        apb_in_access;

  // Instance ports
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
  logic        finished;

  // Clocks
  always #(CLK_PERIOD / 2) clk = ~clk;
  // The period is a variable, which Verilator cannot prove nonzero
  initial begin
    #(PCLK_OFFSET);
    /* verilator lint_off ZERODLY */
    forever #(pclk_period / 2) pclk = ~pclk;
    /* verilator lint_on ZERODLY */
  end

  // Draw the APB clock period from a range, in picoseconds, when the test gives one
  initial begin
    int low;
    int high;
    if ($value$plusargs("pclk_min_ps=%d", low) && $value$plusargs("pclk_max_ps=%d", high)) begin
      pclk_period = real'($urandom_range(high, low)) / 1000.0;
      $display("[tb_top] APB clock period %0.3f ns", pclk_period);
    end
  end

  // Hold the APB reset for six pclk cycles at the start
  initial begin
    repeat (6) @(posedge pclk);
    presetn_pulse <= 1'b1;
  end
  assign presetn = presetn_pulse && !apb_reset_req;

  amb_qec dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_pclk          (pclk),
      .i_presetn       (presetn),
      .i_psel          (psel),
      .i_penable       (penable),
      .i_pwrite        (pwrite),
      .i_paddr         (paddr),
      .i_pwdata        (pwdata),
      .i_pstrb         (pstrb),
      .i_pprot         (pprot),
      .o_prdata        (prdata),
      .o_pready        (pready),
      .o_pslverr       (pslverr),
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

  // Build the instance with fewer decoder lanes when the test asks. A synthesized netlist has
  // no parameter, so the default build leaves it alone.
`ifdef TB_DECODER_LANES
  defparam dut.DECODER_LANES = `TB_DECODER_LANES;
  initial begin
    $display("[tb_top] instance built with %0d decoder lanes", dut.DECODER_LANES);
    if (dut.DECODER_LANES != `TB_DECODER_LANES) error("tb_top", "decoder lanes not overridden");
  end
`endif

  tb_apb_master #(
      .PORTS (1),
      .ADDR_W(12)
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

  tb_env #(
      .PREFIX("")
  ) env (
      .clk           (clk),
      .pclk          (pclk),
      .presetn       (presetn),
      .rst_n         (rst_n),
      .apb_reset_req (apb_reset_req),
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
      .bus_pready    (pready),
      .bus_pslverr   (pslverr),
      .apb_req       (apb_req),
      .apb_write     (apb_write),
      .apb_addr      (apb_addr),
      .apb_wdata     (apb_wdata),
      .apb_strb      (apb_strb),
      .apb_start     (apb_start),
      .apb_done      (apb_done),
      .apb_rdata     (apb_rdata),
      .apb_slverr    (apb_slverr),
      .apb_aborted   (apb_aborted),
      .apb_in_access (apb_in_access),
      .finished      (finished)
  );

  // Verdict
  initial begin
    longint limit_us;
    if (!$value$plusargs("limit_us=%d", limit_us)) limit_us = 20000;
    fork
      wait (finished === 1'b1);
      repeat (limit_us) #1000;
    join_any
    if (finished !== 1'b1) error("tb_top", $sformatf("time limit of %0d us reached", limit_us));
    tb_phase_pkg::report();
    if (error_count == 0) begin
      $display("PASS tb_top");
    end else begin
      $display("FAIL tb_top: %0d errors", error_count);
    end
    $finish;
  end

endmodule
