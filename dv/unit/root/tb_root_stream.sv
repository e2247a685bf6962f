// Root table stream testbench

`timescale 1ns / 1ps

module tb_root_stream;
  import amb_pkg::*;

`ifdef ROOT_LANES
  localparam int unsigned LANES = `ROOT_LANES;
`else
  localparam int unsigned LANES = 4;
`endif
  localparam int unsigned BANKS = 4;
  localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned STUCK_LIMIT = 4000;
  localparam int unsigned REPORT_LIMIT = 20;

  typedef struct packed {
    logic [LANES-1:0]             lane;
    logic [LANES-1:0]             query;
    logic [LANES-1:0][NODE_W-1:0] u;
    logic [LANES-1:0][NODE_W-1:0] v;
    logic [LANES-1:0][SLOT_W-1:0] slot;
  } request_t;

  typedef struct packed {
    logic [LANES-1:0]             tree;
    logic [LANES-1:0]             active;
    logic [LANES-1:0]             capped_odd;
    logic [LANES-1:0][NODE_W-1:0] root;
    logic [LANES-1:0]             joined_active;
    logic [LANES-1:0]             joined_inactive;
  } expect_t;

  typedef struct {
    request_t    request;
    expect_t     want;
    int          index;
    int          recorded;
    bit          is_union;
    bit          run_end;
    int unsigned run_first;
    int          run_count;
    int unsigned accept;
  } pending_t;

  logic                                      clk;
  logic                                      rst_n;
  logic        [    EPOCH_W-1:0]             epoch;
  logic        [     NODE_W-1:0]             cluster_cap;
  logic                                      flush;
  logic                                      clear_valid;
  logic        [BANK_ADDR_W-1:0]             clear_word;
  logic                                      scrub_valid;
  logic        [BANK_ADDR_W-1:0]             scrub_word;
  logic        [    EPOCH_W-1:0]             scrub_epoch;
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
  logic        [      LANES-1:0][NODE_W-1:0] res_other;
  logic        [      LANES-1:0][SLOT_W-1:0] res_slot;
  logic        [      LANES-1:0]             res_active;
  logic        [      LANES-1:0]             res_capped_odd;
  logic        [      LANES-1:0][NODE_W-1:0] res_root;
  joined_t     [      LANES-1:0]             res_joined;
  logic                                      idle;

  pending_t                                  pending_q         [$];
  int                                        errors;
  int                                        checked;
  int                                        sent;
  int                                        accepted;
  int unsigned                               cycles;
  int unsigned                               stuck;
  logic                                      hold_ready;
  logic                                      after_flush;
  int                                        stall_percent;
  int                                        stall_max;
  int                                        stall_left;
  int                                        gap_percent;

  // Requests a cycle, over the spans from a window's first request to its last result
  int                                        span_requests;
  int                                        span_unions;
  int unsigned                               span_first;
  int unsigned                               span_last;
  longint                                    total_requests;
  longint                                    total_unions;
  longint                                    total_cycles;
  int                                        spans;

  // Union requests a cycle, over the runs of union requests between activity queries
  bit                                        run_open;
  int unsigned                               run_first;
  int                                        run_count;
  int unsigned                               last_accept;
  int unsigned                               last_union_result;
  longint                                    run_requests;
  longint                                    run_cycles;
  int                                        runs;
  int unsigned                               latency_max;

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
      .i_scrub_epoch   (scrub_epoch),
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
      .o_res_other     (res_other),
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

  function automatic void fail(string message);
    if (errors < REPORT_LIMIT) begin
      $error("%s", message);
    end
    errors++;
  endfunction

  // Count cycles and catch a table that stops moving
  always @(posedge clk) begin
    cycles <= cycles + 1;
    stuck  <= stuck + 1;
    if (rst_n && (req_valid && req_ready || res_valid && res_ready)) begin
      stuck <= 0;
    end
    if (stuck > STUCK_LIMIT) begin
      $error(
          "watchdog: nothing moved for %0d cycles, %0d requests sent, %0d results checked, %0d pending, idle %b",
          STUCK_LIMIT, sent, checked, pending_q.size(), idle);
      $display("FAIL");
      $finish;
    end
    if (rst_n && $isunknown({req_ready, res_valid, idle})) begin
      fail($sformatf("cycle %0d: unknown handshake or idle output", cycles));
    end
  end

  // Count accepted requests
  always @(posedge clk) begin
    if (rst_n && req_valid && req_ready) begin
      if (span_requests == 0) begin
        span_first = cycles;
      end
      span_requests++;
      for (int lane = 0; lane < LANES; lane++) begin
        if (request.lane[lane] && !request.query[lane]) begin
          span_unions++;
          break;
        end
      end
      last_accept = cycles;
      accepted++;
    end
  end

  // Check results in request order
  always @(posedge clk) begin
    if (rst_n && res_valid && res_ready) begin
      pending_t item;
      span_last = cycles;
      if (pending_q.size() == 0) begin
        fail($sformatf(
             "cycle %0d: result with no request outstanding%s",
             cycles,
             after_flush ? " (after a flush or reset)" : ""
             ));
      end else begin
        item = pending_q.pop_front();
        if (cycles - item.accept > latency_max) begin
          latency_max = cycles - item.accept;
        end
        if (item.is_union) begin
          last_union_result = cycles;
          if (item.run_end) begin
            run_requests += item.run_count;
            run_cycles += cycles - item.run_first + 1;
            runs++;
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          logic bad;
          bad = res_lane[lane] !== item.request.lane[lane];
          if (item.request.lane[lane]) begin
            bad |= res_query[lane] !== item.request.query[lane];
            bad |= res_node[lane] !== item.request.u[lane];
            bad |= res_slot[lane] !== item.request.slot[lane];
            bad |= res_tree[lane] !== item.want.tree[lane];
            bad |= res_root[lane] !== item.want.root[lane];
            bad |= res_joined[lane].active !== item.want.joined_active[lane];
            bad |= res_joined[lane].inactive !== item.want.joined_inactive[lane];
            if (item.request.query[lane]) begin
              bad |= res_active[lane] !== item.want.active[lane];
              bad |= res_capped_odd[lane] !== item.want.capped_odd[lane];
            end else if (item.want.tree[lane]) begin
              bad |= res_other[lane] !== item.request.v[lane];
            end
          end
          if (bad) begin
            fail($sformatf(
                 {
                   "request %0d (recorded cycle %0d) lane %0d at cycle %0d: %s u %0d v %0d",
                   " slot %0d: seen lane %b tree %b active %b capped_odd %b root %0d",
                   " joined %b%b node %0d other %0d slot %0d, expected lane %b tree %b",
                   " active %b capped_odd %b root %0d joined %b%b"
                 },
                 item.index,
                 item.recorded,
                 lane,
                 cycles,
                 item.request.query[lane] ? "query" : "union",
                 item.request.u[lane],
                 item.request.v[lane],
                 item.request.slot[lane],
                 res_lane[lane],
                 res_tree[lane],
                 res_active[lane],
                 res_capped_odd[lane],
                 res_root[lane],
                 res_joined[lane].active,
                 res_joined[lane].inactive,
                 res_node[lane],
                 res_other[lane],
                 res_slot[lane],
                 item.request.lane[lane],
                 item.want.tree[lane],
                 item.want.active[lane],
                 item.want.capped_odd[lane],
                 item.want.root[lane],
                 item.want.joined_active[lane],
                 item.want.joined_inactive[lane]
                 ));
          end
        end
        checked++;
      end
    end
  end

  // Stall the result side for random stretches
  always @(posedge clk) begin
    #2;
    if (stall_left > 0) begin
      stall_left--;
    end else if (stall_percent > 0 && $urandom_range(0, 99) < stall_percent) begin
      stall_left = $urandom_range(1, stall_max);
    end
    res_ready = !hold_ready && stall_left == 0;
  end

  task automatic step();
    @(posedge clk);
    #1;
  endtask

  task automatic clear_ports();
    flush       = 1'b0;
    clear_valid = 1'b0;
    scrub_valid = 1'b0;
    set_valid   = '0;
  endtask

  // Close the span of one window
  task automatic close_span();
    if (span_requests > 0) begin
      total_requests += span_requests;
      total_unions += span_unions;
      total_cycles += span_last - span_first + 1;
      spans++;
    end
    span_requests = 0;
    span_unions   = 0;
  endtask

  // End the run of union requests at the last one sent
  task automatic end_run();
    if (run_open) begin
      if (pending_q.size() > 0 && pending_q[$].is_union) begin
        pending_q[$].run_end   = 1'b1;
        pending_q[$].run_first = run_first;
        pending_q[$].run_count = run_count;
      end else begin
        run_requests += run_count;
        run_cycles += last_union_result - run_first + 1;
        runs++;
      end
    end
    run_open  = 1'b0;
    run_count = 0;
  endtask

  task automatic wait_idle();
    while (!(idle && pending_q.size() == 0)) begin
      step();
    end
  endtask

  initial begin
    string    path;
    string    figure;
    string    tag;
    real      target;
    real      rate;
    real      union_rate;
    int       fd;
    int       code;
    int       value;
    int       index;
    int       recorded;
    int       fields      [11];
    int       port        [14];
    pending_t item;
    string    line;
    bit       window_open;

    errors            = 0;
    checked           = 0;
    sent              = 0;
    accepted          = 0;
    cycles            = 0;
    stuck             = 0;
    stall_left        = 0;
    span_requests     = 0;
    span_unions       = 0;
    span_first        = 0;
    span_last         = 0;
    total_requests    = 0;
    total_unions      = 0;
    total_cycles      = 0;
    spans             = 0;
    run_open          = 1'b0;
    run_first         = 0;
    run_count         = 0;
    last_accept       = 0;
    last_union_result = 0;
    run_requests      = 0;
    run_cycles        = 0;
    runs              = 0;
    latency_max       = 0;
    after_flush       = 1'b0;
    hold_ready        = 1'b0;
    window_open       = 1'b0;
    rst_n             = 1'b0;
    epoch             = '0;
    cluster_cap       = NODE_W'(NODE_COUNT);
    clear_word        = '0;
    scrub_word        = '0;
    scrub_epoch       = '0;
    set_node          = '0;
    req_valid         = 1'b0;
    request           = '0;
    clear_ports();

    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "no +vectors= file given");
    end
    if (!$value$plusargs("res_stall_percent=%d", stall_percent)) begin
      stall_percent = 0;
    end
    if (!$value$plusargs("res_stall_max=%d", stall_max)) begin
      stall_max = 1;
    end
    if (!$value$plusargs("req_gap_percent=%d", gap_percent)) begin
      gap_percent = 0;
    end
    if (!$value$plusargs("figure=%s", figure)) begin
      figure = "";
    end
    if (!$value$plusargs("target_per_cycle=%f", target)) begin
      target = 0.0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    $display(
        "tb_root_stream: %0d lanes, vectors %s, result stalls %0d%% up to %0d cycles, request gaps %0d%%",
        LANES, path, stall_percent, stall_max, gap_percent);

    repeat (4) step();
    rst_n = 1'b1;

    forever begin
      code = $fscanf(fd, "%s", tag);
      if (code != 1 || tag == "X") begin
        break;
      end
      if (tag == "R") begin
        code          = $fscanf(fd, "%d %d", index, recorded);
        item.index    = index;
        item.recorded = recorded;
        item.is_union = 1'b0;
        item.run_end  = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          for (int k = 0; k < 11; k++) begin
            code = $fscanf(fd, "%d", fields[k]);
            if (code != 1) begin
              $fatal(1, "malformed request %0d", index);
            end
          end
          item.request.lane[lane]         = fields[0][0];
          item.request.query[lane]        = fields[1][0];
          item.request.u[lane]            = NODE_W'(fields[2]);
          item.request.v[lane]            = NODE_W'(fields[3]);
          item.request.slot[lane]         = SLOT_W'(fields[4]);
          item.want.tree[lane]            = fields[5][0];
          item.want.active[lane]          = fields[6][0];
          item.want.capped_odd[lane]      = fields[7][0];
          item.want.root[lane]            = NODE_W'(fields[8]);
          item.want.joined_active[lane]   = fields[9][0];
          item.want.joined_inactive[lane] = fields[10][0];
          item.is_union |= fields[0][0] && !fields[1][0];
        end
        if (!item.is_union) begin
          end_run();
        end

        // Leave random gaps between requests
        if (gap_percent > 0 && $urandom_range(0, 99) < gap_percent) begin
          req_valid = 1'b0;
          repeat ($urandom_range(1, 3)) step();
        end
        clear_ports();
        req_valid = 1'b1;
        request   = item.request;
        pending_q.push_back(item);
        sent++;
        value = accepted;
        do step(); while (accepted == value);
        pending_q[$].accept = last_accept;
        if (item.is_union) begin
          if (!run_open) begin
            run_open  = 1'b1;
            run_first = last_accept;
          end
          run_count++;
        end
        after_flush = 1'b0;
        window_open = 1'b1;

        // Keep the request valid when another follows at once
        code        = $fgetc(fd);
        while (code == " " || code == "\n") code = $fgetc(fd);
        if (code != "R") begin
          req_valid = 1'b0;
        end
        code = $ungetc(code, fd);
      end else if (tag == "I") begin
        end_run();
        req_valid = 1'b0;
        clear_ports();
        wait_idle();
        close_span();
      end else if (tag == "G") begin
        code      = $fscanf(fd, "%d", value);
        req_valid = 1'b0;
        clear_ports();
        repeat (value) step();
      end else if (tag == "E") begin
        code  = $fscanf(fd, "%d", value);
        epoch = EPOCH_W'(value);
      end else if (tag == "K") begin
        code        = $fscanf(fd, "%d", value);
        cluster_cap = NODE_W'(value);
      end else if (tag == "P") begin
        for (int k = 0; k < 14; k++) begin
          code = $fscanf(fd, "%d", port[k]);
        end
        req_valid   = 1'b0;
        flush       = port[0][0];
        clear_valid = port[1][0];
        clear_word  = BANK_ADDR_W'(port[2]);
        scrub_valid = port[3][0];
        scrub_word  = BANK_ADDR_W'(port[4]);
        scrub_epoch = EPOCH_W'(port[5]);
        for (int bank = 0; bank < BANKS; bank++) begin
          set_valid[bank] = port[6+2*bank][0];
          set_node[bank]  = NODE_W'(port[7+2*bank]);
        end
        step();
        clear_ports();
      end else if (tag == "Y") begin
        // Reset with requests in flight, then take the clear pass in the first cycle after it
        code      = $fscanf(fd, "%d", value);
        req_valid = 1'b0;
        clear_ports();
        rst_n = 1'b0;
        repeat (value) step();
        rst_n = 1'b1;
        $display("tb_root_stream: reset for %0d cycles at cycle %0d with %0d results outstanding",
                 value, cycles, pending_q.size());
        pending_q.delete();
        run_open      = 1'b0;
        run_count     = 0;
        span_requests = 0;
        span_unions   = 0;
        after_flush   = 1'b1;
        if (res_valid !== 1'b0) begin
          fail($sformatf(
               "cycle %0d: result valid %b in the first cycle after a reset", cycles, res_valid));
        end
      end else if (tag == "A") begin
        // Flush with requests in flight, results held off in the flush cycle
        code      = $fscanf(fd, "%d", value);
        req_valid = 1'b0;
        clear_ports();
        repeat (value) step();
        flush      = 1'b1;
        hold_ready = 1'b1;
        #2;
        step();
        flush      = 1'b0;
        hold_ready = 1'b0;
        $display("tb_root_stream: flush at cycle %0d with %0d results outstanding", cycles,
                 pending_q.size());
        pending_q.delete();
        run_open      = 1'b0;
        run_count     = 0;
        span_requests = 0;
        span_unions   = 0;
        after_flush   = 1'b1;
        if (!idle || res_valid) begin
          fail($sformatf(
               "cycle %0d: idle %b, result valid %b in the cycle after a flush",
               cycles,
               idle,
               res_valid
               ));
        end
      end else begin
        $fatal(1, "bad vector tag %s", tag);
      end
    end
    end_run();
    req_valid = 1'b0;
    clear_ports();
    wait_idle();
    close_span();
    repeat (20) step();
    $fclose(fd);

    rate       = total_cycles > 0 ? real'(total_requests) / real'(total_cycles) : 0.0;
    union_rate = run_cycles > 0 ? real'(run_requests) / real'(run_cycles) : 0.0;
    $display(
        "tb_root_stream: %0d requests sent, %0d results checked, %0d pending, %0d mismatches, %0d cycles",
        sent, checked, pending_q.size(), errors, cycles);
    $display(
        "tb_root_stream: %0d requests (%0d with unions) in %0d cycles over %0d windows, %0.3f requests a cycle",
        total_requests, total_unions, total_cycles, spans, rate);
    $display(
        "tb_root_stream: %0d union requests in %0d cycles over %0d runs, %0.3f union requests a cycle",
        run_requests, run_cycles, runs, union_rate);
    $display("tb_root_stream: longest time from a request to its result %0d cycles", latency_max);
    if (figure != "") begin
      line = $sformatf(
          "FIGURE root_requests type=%s requests=%0d cycles=%0d per_cycle=%0.3f windows=%0d union_requests=%0d union_cycles=%0d union_per_cycle=%0.3f union_runs=%0d",
          figure,
          total_requests,
          total_cycles,
          rate,
          spans,
          run_requests,
          run_cycles,
          union_rate,
          runs
      );
      if (target > 0.0) begin
        line = {line, $sformatf(" target_min=%0.3f", target)};
      end
      $display("%s", line);
      if (target > 0.0 && (rate < target || union_rate < target)) begin
        $error("%0.3f requests and %0.3f union requests a cycle, below the target of %0.3f", rate,
               union_rate, target);
        errors++;
      end
    end
    if (errors == 0 && checked > 0 && pending_q.size() == 0) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

endmodule
