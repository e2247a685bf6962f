// RAM wrapper unit testbench

`ifndef RAM_WORDS
`define RAM_WORDS 64
`endif
`ifndef RAM_WIDTH
`define RAM_WIDTH 16
`endif

module tb_ram;

  localparam int unsigned WORDS = `RAM_WORDS;
  localparam int unsigned WIDTH = `RAM_WIDTH;
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam int unsigned OPERATIONS = 20_000;
  localparam int unsigned WATCHDOG_CYCLES = 4 * OPERATIONS + 4 * WORDS + 1_000;
  localparam int unsigned POWER_UP_SAMPLES = 16;
  localparam int unsigned PORTS = 3;
  localparam int unsigned SINGLE = 0;
  localparam int unsigned PORT_A = 1;
  localparam int unsigned PORT_B = 2;

  logic              clk = 1'b0;
  logic              en              [PORTS];
  logic              we              [PORTS];
  logic [ADDR_W-1:0] addr            [PORTS];
  logic [ WIDTH-1:0] wdata           [PORTS];
  logic [ WIDTH-1:0] wmask           [PORTS];
  logic [ WIDTH-1:0] rdata           [PORTS];

  // Shadow contents, with a mask of the bits written so far
  logic [ WIDTH-1:0] single_data     [WORDS];
  logic [ WIDTH-1:0] single_known    [WORDS];
  logic [ WIDTH-1:0] dual_data       [WORDS];
  logic [ WIDTH-1:0] dual_known      [WORDS];

  // Expected read data of each port, held until its next read
  logic [ WIDTH-1:0] expect_data     [PORTS];
  logic [ WIDTH-1:0] expect_known    [PORTS];
  logic              expect_collision[PORTS];
  logic              read_seen       [PORTS];

  int                errors = 0;
  int                checks = 0;
  int                collisions = 0;
  int                cycles = 0;

  amb_ram_1p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_single (
      .i_clk  (clk),
      .i_en   (en[SINGLE]),
      .i_we   (we[SINGLE]),
      .i_addr (addr[SINGLE]),
      .i_wdata(wdata[SINGLE]),
      .i_wmask(wmask[SINGLE]),
      .o_rdata(rdata[SINGLE])
  );

  amb_ram_2p #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_dual (
      .i_clk    (clk),
      .i_a_en   (en[PORT_A]),
      .i_a_we   (we[PORT_A]),
      .i_a_addr (addr[PORT_A]),
      .i_a_wdata(wdata[PORT_A]),
      .i_a_wmask(wmask[PORT_A]),
      .o_a_rdata(rdata[PORT_A]),
      .i_b_en   (en[PORT_B]),
      .i_b_we   (we[PORT_B]),
      .i_b_addr (addr[PORT_B]),
      .i_b_wdata(wdata[PORT_B]),
      .i_b_wmask(wmask[PORT_B]),
      .o_b_rdata(rdata[PORT_B])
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

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
      word[bit_index] = 1'($urandom);
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0:       return '1;
      1:       return '0;
      default: return random_word();
    endcase
  endfunction

  // Check every read port against the data expected from its last read
  task automatic check_reads();
    for (int port = 0; port < PORTS; port++) begin
      if (!read_seen[port]) begin
        continue;
      end
      checks++;
      // Expect unknown data from a collision only in a four-state run of the behavioural model
      if (expect_collision[port]) begin
`ifndef VERILATOR
`ifndef SYNTHESIS
        if (!$isunknown(rdata[port])) begin
          errors++;
          $error("port %0d: read during a write of the same word gave %h, expected unknown", port,
                 rdata[port]);
        end
`endif
`endif
        continue;
      end
      if (((rdata[port] ^ expect_data[port]) & expect_known[port]) != '0) begin
        errors++;
        $error("port %0d: read %h, expected %h under mask %h", port, rdata[port],
               expect_data[port], expect_known[port]);
      end
    end
  endtask

  // Apply one cycle of requests to the shadow contents
  task automatic apply();
    logic same;
    same = en[PORT_A] && en[PORT_B] && addr[PORT_A] == addr[PORT_B];
    for (int port = 0; port < PORTS; port++) begin
      if (en[port] && !we[port]) begin
        read_seen[port]        = 1'b1;
        expect_collision[port] = 1'b0;
        if (port == SINGLE) begin
          expect_data[port]  = single_data[addr[port]];
          expect_known[port] = single_known[addr[port]];
        end else begin
          expect_data[port]  = dual_data[addr[port]];
          expect_known[port] = dual_known[addr[port]];
          if (same && we[(port==PORT_A)?PORT_B : PORT_A]) begin
            expect_collision[port] = 1'b1;
            collisions++;
          end
        end
      end
    end
    for (int port = 0; port < PORTS; port++) begin
      if (en[port] && we[port]) begin
        if (port == SINGLE) begin
          single_data[addr[port]] = (single_data[addr[port]] & ~wmask[port]) | (wdata[port] & wmask[port]);
          single_known[addr[port]] |= wmask[port];
        end else begin
          dual_data[addr[port]] = (dual_data[addr[port]] & ~wmask[port]) | (wdata[port] & wmask[port]);
          dual_known[addr[port]] |= wmask[port];
        end
      end
    end
  endtask

  // Clock the requests and check the reads they return
  task automatic step();
    @(posedge clk);
    #1;
    apply();
    check_reads();
  endtask

  task automatic idle();
    for (int port = 0; port < PORTS; port++) begin
      en[port]    = 1'b0;
      we[port]    = 1'b0;
      addr[port]  = ADDR_W'($urandom_range(WORDS - 1));
      wdata[port] = random_word();
      wmask[port] = random_word();
    end
  endtask

  task automatic random_request(int port, int hot_address);
    en[port] = ($urandom_range(3) != 0);
    we[port] = $urandom_range(1);
    addr[port] = ($urandom_range(3) == 0) ? ADDR_W'(hot_address) :
        ADDR_W'($urandom_range(WORDS - 1));
    wdata[port] = random_word();
    wmask[port] = random_mask();
  endtask

  initial begin
    int               distinct;
    logic [WIDTH-1:0] first_word;
    int               hot_address;

    $display("ram: WORDS %0d WIDTH %0d, %0d operations", WORDS, WIDTH, OPERATIONS);
    for (int word = 0; word < WORDS; word++) begin
      single_known[word] = '0;
      dual_known[word]   = '0;
      single_data[word]  = '0;
      dual_data[word]    = '0;
    end
    for (int port = 0; port < PORTS; port++) begin
      read_seen[port]        = 1'b0;
      expect_collision[port] = 1'b0;
      expect_data[port]      = '0;
      expect_known[port]     = '0;
    end
    idle();

    // Read unwritten words, which must not power up all alike
`ifndef SYNTHESIS
    distinct = 0;
    for (int word = 0; word < POWER_UP_SAMPLES && word < WORDS; word++) begin
      en[SINGLE]   = 1'b1;
      addr[SINGLE] = ADDR_W'(word);
      en[PORT_A]   = 1'b1;
      addr[PORT_A] = ADDR_W'(word);
      step();
      @(negedge clk);
      if (word == 0) begin
        first_word = rdata[SINGLE];
      end else if (rdata[SINGLE] != first_word) begin
        distinct++;
      end
      if ($isunknown(rdata[SINGLE]) || $isunknown(rdata[PORT_A])) begin
        errors++;
        $error("power-up contents of word %0d unknown", word);
      end
    end
    if (WORDS > 2 && WIDTH > 4 && distinct == 0) begin
      errors++;
      $error("power-up contents are all %h", first_word);
    end
    idle();
    step();
    $display("ram: power-up contents checked, %0d later words differ from word 0", distinct);
`endif

    // Fill the whole array through each port with full masks
    for (int word = 0; word < WORDS; word++) begin
      for (int port = 0; port < PORTS; port++) begin
        en[port]    = 1'b1;
        we[port]    = 1'b1;
        wmask[port] = '1;
        wdata[port] = random_word();
      end
      addr[SINGLE] = ADDR_W'(word);
      addr[PORT_A] = ADDR_W'(word);
      addr[PORT_B] = ADDR_W'(WORDS - 1 - word);
      en[PORT_B]   = (addr[PORT_A] != addr[PORT_B]);
      step();
    end
    idle();
    step();
    $display("ram: array filled");

    // Read it back on every port
    for (int word = 0; word < WORDS; word++) begin
      for (int port = 0; port < PORTS; port++) begin
        en[port]   = 1'b1;
        we[port]   = 1'b0;
        addr[port] = ADDR_W'((port == PORT_B) ? WORDS - 1 - word : word);
      end
      step();
    end
    idle();
    step();
    $display("ram: read back, %0d checks, %0d errors", checks, errors);

    // Random traffic on all ports, with one busy address to force collisions
    hot_address = $urandom_range(WORDS - 1);
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      for (int port = 0; port < PORTS; port++) begin
        random_request(port, hot_address);
      end

      // Turn a second write of one word into a read, since the ports have no conflict handling
      if (en[PORT_A] && en[PORT_B] && we[PORT_A] && we[PORT_B] && addr[PORT_A] == addr[PORT_B]) begin
        we[PORT_B] = 1'b0;
      end
      step();
      if (operation % 5_000 == 4_999) begin
        $display("ram: %0d random operations, %0d checks, %0d collisions", operation + 1, checks,
                 collisions);
      end
    end
    idle();
    step();
    step();

    if (collisions == 0) begin
      errors++;
      $error("no read and write of one word met on the two ports");
    end
    if (errors == 0 && checks > OPERATIONS) begin
      $display("PASS: %0d checks, %0d collisions", checks, collisions);
    end else begin
      $display("FAIL: %0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
