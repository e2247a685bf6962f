// Root table testbench

`timescale 1ns / 1ps

module tb_root;
  import amb_pkg::*;

`ifdef ROOT_LANES
  localparam int unsigned LANES = `ROOT_LANES;
`else
  localparam int unsigned LANES = 2;
`endif
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned SCRUB_QUOTA = (BANK_WORDS + (1 << EPOCH_W) - 2) / ((1 << EPOCH_W) - 1);
  localparam int unsigned WATCHDOG = 2_000_000;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             query;
    logic [LANES-1:0][NODE_W-1:0] u;
    logic [LANES-1:0][NODE_W-1:0] v;
    logic [LANES-1:0][SLOT_W-1:0] slot;
  } request_t;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][NODE_W-1:0] root;
    logic [LANES-1:0]             joined_active;
    logic [LANES-1:0]             joined_inactive;
  } expect_t;

  logic                                      clk;
  logic                                      rst_n;
  logic        [    EPOCH_W-1:0]             epoch;
  logic        [     NODE_W-1:0]             cluster_cap;
  logic                                      flush;
  logic                                      clear_valid;
  logic        [BANK_ADDR_W-1:0]             clear_word;
  logic                                      scrub_valid;
  logic        [BANK_ADDR_W-1:0]             scrub_word;
  logic        [      BANKS-1:0]             set_valid;
  logic        [      BANKS-1:0][NODE_W-1:0] set_node;
  logic                                      req_valid;
  logic                                      req_ready;
  request_t                                  request;
  logic                                      res_valid;
  logic                                      res_ready;
  logic        [      LANES-1:0]             res_lane;
  logic        [      LANES-1:0]             res_query;
  logic        [      LANES-1:0]             res_tree;
  logic        [      LANES-1:0][NODE_W-1:0] res_node;
  logic        [      LANES-1:0][SLOT_W-1:0] res_slot;
  logic        [      LANES-1:0]             res_active;
  logic        [      LANES-1:0]             res_capped_odd;
  logic        [      LANES-1:0][NODE_W-1:0] res_root;
  joined_t     [      LANES-1:0]             res_joined;
  logic                                      idle;

  request_t                                  sent_q         [$];
  expect_t                                   expect_q       [$];
  int                                        errors;
  int                                        checked;
  int                                        groups_sent;
  int unsigned                               cycles;
  logic        [BANK_ADDR_W-1:0]             scrub_pointer;

  amb_root #(
      .LANES(LANES)
  ) u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_epoch         (epoch),
      .i_cluster_cap   (cluster_cap),
      .i_flush         (flush),
      .i_clear_valid   (clear_valid),
      .i_clear_word    (clear_word),
      .i_scrub_valid   (scrub_valid),
      .i_scrub_word    (scrub_word),
      .i_scrub_epoch   (epoch),
      .i_set_valid     (set_valid),
      .i_set_node      (set_node),
      .i_req_valid     (req_valid),
      .o_req_ready     (req_ready),
      .i_req_lane      (request.lane),
      .i_req_query     (request.query),
      .i_req_u         (request.u),
      .i_req_v         (request.v),
      .i_req_slot      (request.slot),
      .o_res_valid     (res_valid),
      .i_res_ready     (res_ready),
      .o_res_lane      (res_lane),
      .o_res_query     (res_query),
      .o_res_tree      (res_tree),
      .o_res_node      (res_node),
      .o_res_other     (),
      .o_res_slot      (res_slot),
      .o_res_active    (res_active),
      .o_res_capped_odd(res_capped_odd),
      .o_res_root      (res_root),
      .o_res_joined    (res_joined),
      .o_idle          (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog: %0d groups sent, %0d checked", groups_sent, checked);
      $display("FAIL");
      $finish;
    end
  end

  // Check results in request order
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      request_t sent;
      expect_t  want;
      if (expect_q.size() == 0) begin
        $error("result with no request outstanding");
        errors++;
      end else begin
        sent = sent_q.pop_front();
        want = expect_q.pop_front();
        for (int lane = 0; lane < LANES; lane++) begin
          if (res_lane[lane] !== want.lane[lane]
              || (want.lane[lane] && (res_query[lane] !== sent.query[lane]
                  || res_node[lane] !== sent.u[lane] || res_slot[lane] !== sent.slot[lane]
                  || res_tree[lane] !== want.tree[lane] || res_root[lane] !== want.root[lane]
                  || res_joined[lane].active !== want.joined_active[lane]
                  || res_joined[lane].inactive !== want.joined_inactive[lane]
                  || (sent.query[lane] && (res_active[lane] !== want.active[lane]
                      || res_capped_odd[lane] !== want.capped_odd[lane]))))) begin
            if (errors < 20) begin
              $error({"group %0d lane %0d: %s u %0d v %0d: tree %b active %b capped %b root %0d",
                      " joined %b%b, expected %b %b %b %0d joined %b%b"}, checked, lane,
                       sent.query[lane] ? "query" : "union", sent.u[lane], sent.v[lane],
                       res_tree[lane], res_active[lane], res_capped_odd[lane], res_root[lane],
                       res_joined[lane].active, res_joined[lane].inactive, want.tree[lane],
                       want.active[lane], want.capped_odd[lane], want.root[lane],
                       want.joined_active[lane], want.joined_inactive[lane]);
            end
            errors++;
          end
        end
        checked++;
      end
    end
  end

  // Stall the result side at random
  always @(posedge clk) begin
    res_ready <= ($urandom_range(0, 3) != 0);
  end

  task automatic wait_idle();
    do @(posedge clk); while (!(idle && expect_q.size() == 0));
    @(posedge clk);
  endtask

  task automatic scrub_words(int count);
    for (int step = 0; step < count; step++) begin
      scrub_valid <= 1'b1;
      scrub_word  <= scrub_pointer;
      scrub_pointer = (scrub_pointer == BANK_ADDR_W'(BANK_WORDS - 1)) ? '0 : scrub_pointer + 1'b1;
      @(posedge clk);
    end
    scrub_valid <= 1'b0;
    repeat (3) @(posedge clk);
  endtask

  initial begin
    string    path;
    string    tag;
    int       fd;
    int       code;
    int       windows;
    int       value;
    int       lane_valid;
    int       query;
    int       u;
    int       v;
    int       slot;
    int       tree;
    int       active;
    int       capped_odd;
    int       joined_active;
    int       joined_inactive;
    int       root;
    int       defect_count;
    request_t next;
    expect_t  want;

    errors        = 0;
    checked       = 0;
    groups_sent   = 0;
    cycles        = 0;
    windows       = 0;
    scrub_pointer = '0;
    rst_n         = 1'b0;
    epoch         = '0;
    cluster_cap   = NODE_W'(NODE_COUNT);
    flush         = 1'b0;
    clear_valid   = 1'b0;
    clear_word    = '0;
    scrub_valid   = 1'b0;
    scrub_word    = '0;
    set_valid     = '0;
    set_node      = '0;
    req_valid     = 1'b0;
    request       = '0;

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    $display("tb_root: %0d lanes, vectors %s", LANES, path);

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Clear every word after reset
    for (int word = 0; word < BANK_WORDS / 2; word++) begin
      clear_valid <= 1'b1;
      clear_word  <= BANK_ADDR_W'(word);
      @(posedge clk);
    end
    clear_valid <= 1'b0;
    @(posedge clk);

    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "X") begin
        break;
      end
      if (tag == "W") begin
        code = $fscanf(fd, "%d %d %d", value, u, defect_count);
        wait_idle();
        flush       <= 1'b1;
        epoch       <= EPOCH_W'(value);
        cluster_cap <= NODE_W'(u);
        @(posedge clk);
        flush <= 1'b0;
        scrub_words(SCRUB_QUOTA);
        windows++;
        $display("tb_root: window %0d, epoch %0d, cap %0d, %0d defects, %0d groups checked",
                 windows, value, u, defect_count, checked);
      end else if (tag == "S") begin
        code = $fscanf(fd, "%d", value);
        set_valid              <= '0;
        set_valid[value%BANKS] <= 1'b1;
        set_node[value%BANKS]  <= NODE_W'(value);
        @(posedge clk);
        set_valid <= '0;
      end else if (tag == "R") begin
        for (int lane = 0; lane < LANES; lane++) begin
          code             = $fscanf(fd, "%d %d %d %d %d", lane_valid, query, u, v, slot);
          next.lane[lane]  = lane_valid[0];
          next.query[lane] = query[0];
          next.u[lane]     = NODE_W'(u);
          next.v[lane]     = NODE_W'(v);
          next.slot[lane]  = SLOT_W'(slot);
        end
        code = $fscanf(fd, "%s", tag);
        for (int lane = 0; lane < LANES; lane++) begin
          code = $fscanf(
              fd,
              "%d %d %d %d %d %d %d",
              lane_valid,
              tree,
              active,
              capped_odd,
              root,
              joined_active,
              joined_inactive
          );
          want.lane[lane] = lane_valid[0];
          want.tree[lane] = tree[0];
          want.active[lane] = active[0];
          want.capped_odd[lane] = capped_odd[0];
          want.root[lane] = NODE_W'(root);
          want.joined_active[lane] = joined_active[0];
          want.joined_inactive[lane] = joined_inactive[0];
        end

        // Leave random gaps between groups
        if ($urandom_range(0, 4) == 0) begin
          req_valid <= 1'b0;
          repeat ($urandom_range(1, 3)) @(posedge clk);
        end
        req_valid <= 1'b1;
        request   <= next;
        sent_q.push_back(next);
        expect_q.push_back(want);
        groups_sent++;
        do @(posedge clk); while (!req_ready);
        req_valid <= 1'b0;
      end else begin
        $fatal(1, "bad vector tag %s", tag);
      end
    end
    wait_idle();
    $fclose(fd);

    $display("tb_root: %0d windows, %0d groups sent, %0d checked, %0d mismatches, %0d cycles",
             windows, groups_sent, checked, errors, cycles);
    if (errors == 0 && checked == groups_sent && checked > 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
