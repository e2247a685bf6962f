// CRC-32 unit testbench

module tb_crc32;
  import amb_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned WORDS_MAX = 64;

  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic              clear;
  logic              valid;
  logic [WORD_W-1:0] data;
  logic [WORD_W-1:0] crc;

  int                errors = 0;
  int                checks = 0;
  int                cycles = 0;

  amb_crc32 u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(clear),
      .i_valid(valid),
      .i_data (data),
      .o_crc  (crc)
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

  task automatic check(string what, logic [WORD_W-1:0] expected);
    checks++;
    if (crc !== expected) begin
      errors++;
      $error("%s: CRC %08h, expected %08h", what, crc, expected);
    end
  endtask

  task automatic idle_cycles(int count);
    repeat (count) begin
      @(negedge clk);
      clear = 1'b0;
      valid = 1'b0;
      data  = WORD_W'($urandom);
    end
  endtask

  initial begin
    int                 handle;
    int                 frame_count;
    int                 length;
    logic  [WORD_W-1:0] words       [WORDS_MAX];
    logic  [WORD_W-1:0] expected    [WORDS_MAX];
    string              vectors;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "crc_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    void'($fscanf(handle, "%d", frame_count));
    $display("crc32: %0d frames from %s", frame_count, vectors);

    // Reset, then expect the CRC of no data
    clear = 1'b0;
    valid = 1'b0;
    data  = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    check("after reset", '0);

    for (int frame = 0; frame < frame_count; frame++) begin
      void'($fscanf(handle, "%d", length));
      for (int k = 0; k < length; k++) begin
        void'($fscanf(handle, "%h %h", words[k], expected[k]));
      end

      // Start with a clear alone or with the first word
      @(negedge clk);
      clear = 1'b1;
      valid = ($urandom_range(1) == 1);
      data  = words[0];
      for (int k = (valid ? 1 : 0); k <= length; k++) begin
        @(negedge clk);
        if (k > 0) begin
          check($sformatf("frame %0d word %0d", frame, k - 1), expected[k-1]);
        end
        if (k == length) begin
          break;
        end

        // Insert idle cycles between words
        while ($urandom_range(
            3
        ) == 0) begin
          clear = 1'b0;
          valid = 1'b0;
          data  = WORD_W'($urandom);
          @(negedge clk);
          if (k > 0) begin
            check($sformatf("frame %0d idle after word %0d", frame, k - 1), expected[k-1]);
          end
        end
        clear = 1'b0;
        valid = 1'b1;
        data  = words[k];
      end
      clear = 1'b0;
      valid = 1'b0;

      // Reset in the middle of some frames
      if (frame % 50 == 25) begin
        valid = 1'b1;
        data  = WORD_W'($urandom);
        rst_n = 1'b0;
        @(negedge clk);
        valid = 1'b0;
        rst_n = 1'b1;
        check($sformatf("reset after frame %0d", frame), '0);
      end
      if (frame % 100 == 0) begin
        $display("crc32: %0d frames done, %0d checks", frame + 1, checks);
      end
    end
    $fclose(handle);
    idle_cycles(2);

    if (errors == 0 && checks > 0) begin
      $display("PASS: %0d frames, %0d checks", frame_count, checks);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
