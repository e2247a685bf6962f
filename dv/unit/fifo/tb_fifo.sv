// FIFO unit testbench

`ifndef FIFO_WIDTH
`define FIFO_WIDTH 12
`endif
`ifndef FIFO_DEPTH
`define FIFO_DEPTH 4
`endif

module tb_fifo;

  localparam int unsigned WIDTH = `FIFO_WIDTH;
  localparam int unsigned DEPTH = `FIFO_DEPTH;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned WATCHDOG_CYCLES = CYCLES + 1_000;
  localparam int unsigned PHASES = 4;

  logic               clk = 1'b0;
  logic               rst_n = 1'b0;
  logic               in_valid;
  logic               in_ready;
  logic [  WIDTH-1:0] in_data;
  logic               out_valid;
  logic               out_ready;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  logic [  WIDTH-1:0] expected         [$];
  int                 errors = 0;
  int                 pushes = 0;
  int                 pops = 0;
  int                 full_cycles = 0;
  int                 stall_cycles = 0;
  int                 cycles = 0;
  int                 push_percent;
  int                 pop_percent;

  amb_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data),
      .o_count(count)
  );

  always #5 clk = ~clk;

  // Stop a hung run
  always @(posedge clk) begin
    cycles++;
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  // Compare the outputs with the queue model and update it on each edge
  always @(posedge clk) begin
    if (rst_n) begin
      if (count != COUNT_W'(expected.size())) begin
        errors++;
        $error("count %0d, model holds %0d", count, expected.size());
      end
      if (in_ready !== (expected.size() < DEPTH)) begin
        errors++;
        $error("ready %b with %0d held", in_ready, expected.size());
      end
      if (out_valid !== (expected.size() > 0)) begin
        errors++;
        $error("valid %b with %0d held", out_valid, expected.size());
      end
      if (out_valid && out_ready) begin
        pops++;
        if (out_data !== expected[0]) begin
          errors++;
          $error("popped %h, expected %h", out_data, expected[0]);
        end
        void'(expected.pop_front());
      end
      if (in_valid && in_ready) begin
        pushes++;
        expected.push_back(in_data);
      end
      if (!in_ready) begin
        full_cycles++;
      end
      if (out_valid && !out_ready) begin
        stall_cycles++;
      end
    end else begin
      expected.delete();
    end
  end

  // Drive the producer, holding a refused word until it is taken
  always @(posedge clk) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_data  <= '0;
    end else if (!in_valid || in_ready) begin
      in_valid <= ($urandom_range(99) < push_percent);
      in_data  <= WIDTH'({$urandom, $urandom});
    end
  end

  // Drive the consumer with random backpressure
  always @(posedge clk) begin
    out_ready <= ($urandom_range(99) < pop_percent);
  end

  initial begin
    out_ready    = 1'b0;
    push_percent = 50;
    pop_percent  = 50;
    $display("fifo: WIDTH %0d DEPTH %0d, %0d cycles", WIDTH, DEPTH, CYCLES);
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Sweep the load from a filling to a draining queue
    for (int phase = 0; phase < PHASES; phase++) begin
      case (phase)
        0: begin
          push_percent = 90;
          pop_percent  = 30;
        end
        1: begin
          push_percent = 30;
          pop_percent  = 90;
        end
        2: begin
          push_percent = 70;
          pop_percent  = 70;
        end
        default: begin
          push_percent = 100;
          pop_percent  = 100;
        end
      endcase
      repeat (CYCLES / PHASES / 2) @(posedge clk);

      // Reset with the queue in use
      rst_n <= 1'b0;
      @(posedge clk);
      rst_n <= 1'b1;
      repeat (CYCLES / PHASES / 2) @(posedge clk);
      $display("fifo: phase %0d done, %0d pushes, %0d pops, %0d errors", phase, pushes, pops,
               errors);
    end

    if (full_cycles == 0 || stall_cycles == 0) begin
      errors++;
      $error("backpressure not exercised: %0d full cycles, %0d stalled cycles", full_cycles,
             stall_cycles);
    end
    if (errors == 0 && pops > CYCLES / 4) begin
      $display("PASS: %0d pushes, %0d pops, %0d full cycles", pushes, pops, full_cycles);
    end else begin
      $display("FAIL: %0d errors, %0d pops", errors, pops);
    end
    $finish;
  end

endmodule
