// Reset from unknown state

`timescale 1ns / 1ps

module tb_reset_x;
  import tb_pkg::*;

  localparam real CLK_PERIOD = 12.5;
  localparam real PCLK_PERIOD = 40.0;
  localparam real PCLK_OFFSET = 3.1;

  // Hold both resets for at least eight pclk cycles, twice the minimum width.
  // Core outputs are checked from the sixteenth core edge in reset and APB
  // outputs from the fourth pclk edge, so every register has seen several
  // reset edges by then.
  localparam int RESET_PCLK_CYCLES = 8;
  localparam int CORE_SETTLE_CYCLES = 16;
  localparam int APB_SETTLE_CYCLES = 4;
  localparam int IDLE_CYCLES = 400;
  localparam int READY_LIMIT = 64;
  localparam int STATUS_POLLS = 200;
  localparam logic [31:0] STATUS_IDLE = 32'h0000_00A0;
  localparam logic [31:0] STATUS_MASK = 32'h0000_0FFF;

  logic         clk = 1'b0;
  logic         pclk = 1'b0;
  logic         rst_n = 1'b0;
  logic         presetn = 1'b0;

  // APB bus
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic  [11:0] paddr = '0;
  logic  [31:0] pwdata = '0;
  logic  [ 3:0] pstrb = '0;
  logic  [ 2:0] pprot = '0;
  logic  [31:0] prdata;
  logic         pready;
  logic         pslverr;

  // Idle core inputs
  logic         s_tvalid = 1'b0;
  logic  [31:0] s_tdata = 32'h5A5A_A5A5;
  logic         s_tlast = 1'b0;
  logic         tinj_req = 1'b0;
  logic         ff_req_valid = 1'b0;
  logic  [31:0] ff_req_round = 32'd0;
  logic         ff_req_basis = 1'b0;
  logic         ff_req_raw = 1'b0;
  logic  [ 7:0] ff_req_tag = 8'd0;
  logic         ff_rsp_ready = 1'b1;

  // Core outputs
  logic         s_tready;
  logic         tinj_grant;
  logic  [ 2:0] throttle_level;
  logic         stall;
  logic  [ 2:0] stall_reason;
  logic         patch_lost;
  logic         ff_req_ready;
  logic         ff_rsp_valid;
  logic  [ 7:0] ff_rsp_tag;
  logic         ff_rsp_outcome;
  logic  [ 1:0] ff_rsp_status;
  logic         trace_x_valid;
  logic  [ 1:0] trace_x_kind;
  logic  [31:0] trace_x_round;
  logic  [ 6:0] trace_x_index;
  logic  [ 3:0] trace_x_gen;
  logic  [ 1:0] trace_x_marks;
  logic         trace_z_valid;
  logic  [ 1:0] trace_z_kind;
  logic  [31:0] trace_z_round;
  logic  [ 6:0] trace_z_index;
  logic  [ 3:0] trace_z_gen;
  logic  [ 1:0] trace_z_marks;
  logic         irq;

  // Checking state
  logic         core_watch = 1'b0;
  logic         apb_watch = 1'b0;
  int           core_checks = 0;
  int           apb_checks = 0;
  int           accesses = 0;
  string        core_failure = "";
  string        apb_failure = "";

  // Clocks
  always #(CLK_PERIOD / 2) clk = ~clk;
  initial begin
    #(PCLK_OFFSET);
    forever #(PCLK_PERIOD / 2) pclk = ~pclk;
  end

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

  // Report a run of equal failures once
  function automatic void report(string where, ref string last, input string cycle, string text);
    if (text != "" && text != last) begin
      error(where, {cycle, ":", text});
    end
    last = text;
  endfunction

  function automatic string unknown(string name, logic [31:0] value, int width);
    string bits;
    logic  seen;
    bits = "";
    seen = 1'b0;
    for (int bit_index = width - 1; bit_index >= 0; bit_index--) begin
      bits = {bits, $sformatf("%b", value[bit_index])};
      if ($isunknown(value[bit_index])) seen = 1'b1;
    end
    return seen ? $sformatf(" %s=%s", name, bits) : "";
  endfunction

  // Check the core outputs
  // The values hold in reset and while the instance stays disabled. Ready and
  // throttle outputs are required to be known only.
  always @(negedge clk) begin
    if (core_watch) begin
      string text;
      text = {
        unknown("o_s_tready", s_tready, 1),
        unknown("o_ff_req_ready", ff_req_ready, 1),
        unknown("o_throttle_level", throttle_level, 3),
        unknown("o_stall_reason", stall_reason, 3)
      };
      if (tinj_grant !== 1'b0) text = {text, $sformatf(" o_tinj_grant=%b", tinj_grant)};
      if (stall !== 1'b1) text = {text, $sformatf(" o_stall=%b", stall)};
      if (!$isunknown(stall_reason) && stall_reason !== REASON_DISABLED) begin
        text = {text, $sformatf(" o_stall_reason=%0d", stall_reason)};
      end
      if (patch_lost !== 1'b0) text = {text, $sformatf(" o_patch_lost=%b", patch_lost)};
      if (ff_rsp_valid !== 1'b0) text = {text, $sformatf(" o_ff_rsp_valid=%b", ff_rsp_valid)};
      if (trace_x_valid !== 1'b0) text = {text, $sformatf(" o_trace_x_valid=%b", trace_x_valid)};
      if (trace_z_valid !== 1'b0) text = {text, $sformatf(" o_trace_z_valid=%b", trace_z_valid)};
      if (irq !== 1'b0) text = {text, $sformatf(" o_irq=%b", irq)};
      if (!rst_n) begin
        if (s_tready !== 1'b0) text = {text, $sformatf(" o_s_tready=%b in reset", s_tready)};
        if (ff_req_ready !== 1'b0)
          text = {text, $sformatf(" o_ff_req_ready=%b in reset", ff_req_ready)};
      end
      report("core", core_failure, $sformatf("cycle %0d", core_checks), text);
      core_checks++;
    end
  end

  // Check the APB outputs
  always @(negedge pclk) begin
    if (apb_watch) begin
      string text;
      text = {unknown("o_pready", pready, 1), unknown("o_pslverr", pslverr, 1)};
      if (!presetn && (pready !== 1'b1 || pslverr !== 1'b0)) begin
        text = {text, $sformatf(" o_pready=%b o_pslverr=%b in reset", pready, pslverr)};
      end
      report("apb", apb_failure, $sformatf("pclk cycle %0d", apb_checks), text);
      apb_checks++;
    end
  end

  // Read one register
  task automatic read_reg(logic [11:0] address, output logic [31:0] data, output logic slverr,
                          output logic done);
    int waited;
    @(posedge pclk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= address;
    @(posedge pclk);
    penable <= 1'b1;
    done   = 1'b0;
    waited = 0;
    while (!done && waited < READY_LIMIT) begin
      @(posedge pclk);
      if (pready === 1'b1) done = 1'b1;
      waited++;
    end
    data   = prdata;
    slverr = pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    accesses++;
    if (!done) begin
      error("apb", $sformatf("address 0x%03h: no PREADY in %0d cycles", address, READY_LIMIT));
    end else if ($isunknown(data) || $isunknown(slverr)) begin
      error("apb", $sformatf("address 0x%03h: PRDATA %h PSLVERR %b", address, data, slverr));
    end
  endtask

  task automatic check_reg(logic [11:0] address, logic [31:0] expected, logic [31:0] mask);
    logic [31:0] data;
    logic        slverr;
    logic        done;
    read_reg(address, data, slverr, done);
    if (done && (slverr !== 1'b0 || (data & mask) !== (expected & mask))) begin
      error(
          "apb", $sformatf(
          "address 0x%03h: read %h PSLVERR %b, expected %h", address, data, slverr, expected & mask
          ));
    end
  endtask

  // Wait for the end of the initialization pass
  task automatic wait_initialized();
    logic [31:0] data;
    logic        slverr;
    logic        done;
    for (int poll = 0; poll < STATUS_POLLS; poll++) begin
      read_reg(REG_STATUS, data, slverr, done);
      if (done && slverr === 1'b0 && data[STATUS_INITIALIZING] === 1'b0) begin
        $display("[tb_reset_x] initialization pass over after %0d STATUS reads", poll + 1);
        return;
      end
    end
    error("apb", $sformatf("STATUS.INITIALIZING still set after %0d reads", STATUS_POLLS));
  endtask

  // Sequence
  initial begin
    $display("[tb_reset_x] both resets low from time 0, every register unknown");
    fork
      begin
        repeat (CORE_SETTLE_CYCLES) @(posedge clk);
        core_watch <= 1'b1;
      end
      begin
        repeat (APB_SETTLE_CYCLES) @(posedge pclk);
        apb_watch <= 1'b1;
      end
    join
    repeat (RESET_PCLK_CYCLES - APB_SETTLE_CYCLES) @(posedge pclk);
    presetn <= 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    $display("[tb_reset_x] resets released, %0d core cycles checked in reset", core_checks);

    repeat (IDLE_CYCLES) @(posedge clk);
    $display("[tb_reset_x] %0d core cycles idle after reset", IDLE_CYCLES);

    check_reg(REG_ID, ID_VALUE, 32'hFFFF_FFFF);
    wait_initialized();
    check_reg(REG_STATUS, STATUS_IDLE, STATUS_MASK);
    for (int k = 0; k < RESET_VALUES; k++) begin
      check_reg(RESET_ADDR[k], RESET_DATA[k], 32'hFFFF_FFFF);
    end
    check_reg(REG_IRQ_ENABLE, 32'd0, 32'hFFFF_FFFF);
    check_reg(REG_TABLE_STATUS, 32'd0, 32'hFFFF_FFFF);
    check_reg(REG_MARK_OVERFLOWS, 32'd0, 32'hFFFF_FFFF);
    for (int k = 0; k < TABLE_WORDS; k++) begin
      check_reg(table_address(k), table_reset_word(k), 32'hFFFF_FFFF);
    end
    repeat (4) @(posedge clk);

    $display("[tb_reset_x] %0d core cycles and %0d pclk cycles checked, %0d register reads",
             core_checks, apb_checks, accesses);
    if (core_checks == 0 || apb_checks == 0) error("tb_reset_x", "no output was checked");
    if (error_count == 0) begin
      $display("PASS tb_reset_x");
    end else begin
      $display("FAIL tb_reset_x: %0d errors", error_count);
    end
    $finish;
  end

endmodule
