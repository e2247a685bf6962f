// Root table banks and port allocation

module amb_root_banks #(
    parameter  int unsigned ADDR_W      = amb_pkg::NODE_W,
    parameter  int unsigned BANK_WORDS  = amb_pkg::NODE_COUNT / 4,
    parameter  int unsigned ENTRY_W     = 32,
    parameter  int unsigned WRITES      = 2 * amb_pkg::LANES,
    parameter  int unsigned ENDS        = 2 * amb_pkg::LANES,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS)
) (
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_flush,
    // Maintenance accesses, which take every port
    input  logic                                            i_maintenance,
    input  logic [ BANKS-1:0][  PORTS-1:0]                  i_maint_en,
    input  logic [ BANKS-1:0][  PORTS-1:0]                  i_maint_we,
    input  logic [ BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] i_maint_word,
    input  logic [ BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] i_maint_data,
    // Buffered root writes that wait, and the ports of those granted in this cycle
    input  logic [WRITES-1:0]                               i_write_wait,
    input  logic [WRITES-1:0][ ADDR_W-1:0]                  i_write_addr,
    input  logic [ BANKS-1:0][  PORTS-1:0]                  i_write_en,
    input  logic [ BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] i_write_word,
    input  logic [ BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] i_write_data,
    // Find reads
    input  logic                                            i_find_valid,
    input  logic [  ENDS-1:0]                               i_read_want,
    input  logic [  ENDS-1:0]                               i_read_busy,
    input  logic [  ENDS-1:0][ ADDR_W-1:0]                  i_read_addr,
    output logic [  ENDS-1:0]                               o_read_grant,
    output logic [  ENDS-1:0][ BANK_W-1:0]                  o_read_bank,
    output logic [  ENDS-1:0]                               o_read_port,
    // Path compression writes
    input  logic [  ENDS-1:0]                               i_compress_valid,
    input  logic [  ENDS-1:0][ ADDR_W-1:0]                  i_compress_addr,
    input  logic [  ENDS-1:0][ENTRY_W-1:0]                  i_compress_data,
    input  logic [  ENDS-1:0][        1:0]                  i_compress_rank,
    // Query reads, on ports that no request takes
    input  logic [ BANKS-1:0][  PORTS-1:0]                  i_query_en,
    input  logic [ BANKS-1:0][  PORTS-1:0][BANK_ADDR_W-1:0] i_query_word,
    // Read data, one cycle after the access
    output logic [ BANKS-1:0][  PORTS-1:0][    ENTRY_W-1:0] o_rdata
);

  localparam int unsigned REQS = 2 * ENDS;
  localparam int unsigned READ_BASE = 0;
  localparam int unsigned COMPRESS_BASE = ENDS;
  localparam logic [REQS-1:0] READ_SET = ((REQS'(1) << ENDS) - 1'b1) << READ_BASE;

  function automatic logic [BANK_ADDR_W-1:0] word_of(logic [ADDR_W-1:0] addr);
    return BANK_ADDR_W'(addr >> BANK_W);
  endfunction

  // Set every bit above a set bit, a prefix OR in log2(REQS) levels
  function automatic logic [REQS-1:0] above_any(logic [REQS-1:0] req);
    logic [REQS-1:0] seen;
    seen = req;
    for (int span = 1; span < REQS; span = 2 * span) begin
      seen = seen | (seen << span);
    end
    return seen << 1;
  endfunction

  // Rank each request among the earlier ones on its bank, saturated at two
  // Prefix ORs on whole vectors keep the port allocation a few gates deep for any number of
  // requests: one ORs the requests, the other the requests that have one before them.
  function automatic logic [REQS-1:0][1:0] bank_rank(logic [REQS-1:0] req,
                                                     logic [REQS-1:0][BANK_W-1:0] bank);
    logic [REQS-1:0][1:0] rank;
    logic [REQS-1:0]      on_bank;
    logic [REQS-1:0]      one_before;
    logic [REQS-1:0]      two_before;
    rank = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < REQS; i++) begin
        on_bank[i] = req[i] && bank[i] == BANK_W'(b);
      end
      one_before = above_any(on_bank);
      two_before = above_any(on_bank & one_before);
      for (int i = 0; i < REQS; i++) begin
        if (bank[i] == BANK_W'(b)) begin
          rank[i] = {two_before[i], one_before[i] && !two_before[i]};
        end
      end
    end
    return rank;
  endfunction

  // Add two counts saturated at two
  function automatic logic [1:0] add_saturated(logic [1:0] a, logic [1:0] b);
    return (a[1] || b[1] || (a[0] && b[0])) ? 2'd2 : (a | b);
  endfunction

  // Count the requests on each bank, saturated at two
  function automatic logic [BANKS-1:0][1:0] bank_total(logic [REQS-1:0] req,
                                                       logic [REQS-1:0][BANK_W-1:0] bank);
    logic [BANKS-1:0][1:0] total;
    logic [ REQS-1:0]      on_bank;
    logic                  any;
    logic                  two;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < REQS; i++) begin
        on_bank[i] = req[i] && bank[i] == BANK_W'(b);
      end
      any      = |on_bank;
      two      = |(on_bank & above_any(on_bank));
      total[b] = {two, any && !two};
    end
    return total;
  endfunction

  logic [BANKS-1:0][      PORTS-1:0]                  ram_en;
  logic [BANKS-1:0][      PORTS-1:0]                  ram_we;
  logic [BANKS-1:0][      PORTS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic [BANKS-1:0][      PORTS-1:0][    ENTRY_W-1:0] ram_wdata;
  logic [ REQS-1:0]                                   alloc_req;
  logic [ REQS-1:0][     BANK_W-1:0]                  alloc_bank;
  logic [ REQS-1:0][BANK_ADDR_W-1:0]                  alloc_word;
  logic [ REQS-1:0][            1:0]                  alloc_rank;
  logic [ REQS-1:0][            1:0]                  read_rank;
  logic [ REQS-1:0][            1:0]                  compress_rank;
  logic [BANKS-1:0][            1:0]                  write_total;
  logic [BANKS-1:0][            1:0]                  read_total;
  logic [ REQS-1:0]                                   alloc_grant;
  logic [ REQS-1:0]                                   alloc_port;
  logic [ ENDS-1:0]                                   read_blocked;
  logic [ ENDS-1:0]                                   compress_blocked;
  logic [BANKS-1:0][      PORTS-1:0][BANK_ADDR_W-1:0] ranked_word;
  logic [BANKS-1:0][      PORTS-1:0][    ENTRY_W-1:0] ranked_data;
  logic [BANKS-1:0][            1:0]                  compress_offset;
  logic [BANKS-1:0][      PORTS-1:0][BANK_ADDR_W-1:0] compress_word;
  logic [BANKS-1:0][      PORTS-1:0][    ENTRY_W-1:0] compress_data;

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    amb_ram_2p #(
        .WORDS(BANK_WORDS),
        .WIDTH(ENTRY_W)
    ) u_ram (
        .i_clk    (i_clk),
        .i_a_en   (ram_en[bank][0]),
        .i_a_we   (ram_we[bank][0]),
        .i_a_addr (ram_addr[bank][0]),
        .i_a_wdata(ram_wdata[bank][0]),
        .i_a_wmask({ENTRY_W{1'b1}}),
        .o_a_rdata(o_rdata[bank][0]),
        .i_b_en   (ram_en[bank][1]),
        .i_b_we   (ram_we[bank][1]),
        .i_b_addr (ram_addr[bank][1]),
        .i_b_wdata(ram_wdata[bank][1]),
        .i_b_wmask({ENTRY_W{1'b1}}),
        .o_b_rdata(o_rdata[bank][1])
    );
  end

  // Collect the requests: buffered writes, then reads, then compression
  // A read or compression of a word with a buffered write waits, because a read and a write of
  // one word in one cycle return unknown data and two writes are illegal.
  always_comb begin
    alloc_req  = '0;
    alloc_bank = '0;
    alloc_word = '0;

    for (int e = 0; e < ENDS; e++) begin
      read_blocked[e] = 1'b0;
      for (int w = 0; w < WRITES; w++) begin
        if (i_write_wait[w] && i_write_addr[w] == i_read_addr[e]) begin
          read_blocked[e] = 1'b1;
        end
      end
      alloc_req[READ_BASE+e]  = i_find_valid && i_read_want[e] && !read_blocked[e];
      alloc_bank[READ_BASE+e] = i_read_addr[e][BANK_W-1:0];
      alloc_word[READ_BASE+e] = word_of(i_read_addr[e]);
    end

    // The find stage has dropped the compressions that meet a buffered write or each other. One
    // that meets a walk still reading waits, and the walk's state stands in for its late request.
    for (int e = 0; e < ENDS; e++) begin
      compress_blocked[e] = 1'b0;
      for (int j = 0; j < ENDS; j++) begin
        if (i_find_valid && i_read_busy[j] && i_read_addr[j] == i_compress_addr[e]) begin
          compress_blocked[e] = 1'b1;
        end
      end
      alloc_req[COMPRESS_BASE+e]  = i_compress_valid[e] && !compress_blocked[e];
      alloc_bank[COMPRESS_BASE+e] = i_compress_addr[e][BANK_W-1:0];
      alloc_word[COMPRESS_BASE+e] = word_of(i_compress_addr[e]);
    end
  end

  // Grant the first two requests of each bank after the writes, which hold the first ports
  // Each class is ranked on its own and offset by the counts of the classes ahead of it, so
  // the late read requests do not ripple through the compressions' scan.
  assign read_rank = bank_rank(alloc_req & READ_SET, alloc_bank);
  // The compressions were ranked among themselves a cycle ahead. One dropped since leaves a gap
  // in the ranks, which only loses its port for that cycle.
  always_comb begin
    compress_rank = '0;
    for (int e = 0; e < ENDS; e++) begin
      compress_rank[COMPRESS_BASE+e] = i_compress_rank[e];
    end
  end
  assign read_total = bank_total(alloc_req & READ_SET, alloc_bank);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      write_total[b] = {i_write_en[b][1], i_write_en[b][0] && !i_write_en[b][1]};
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      if (i < COMPRESS_BASE) begin
        alloc_rank[i] = add_saturated(write_total[alloc_bank[i]], read_rank[i]);
      end else begin
        alloc_rank[i] = add_saturated(
            add_saturated(write_total[alloc_bank[i]], read_total[alloc_bank[i]]), compress_rank[i]);
      end
    end
  end

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      alloc_grant[i] = alloc_req[i] && !alloc_rank[i][1];
      alloc_port[i]  = alloc_rank[i][0];
    end
    for (int e = 0; e < ENDS; e++) begin
      o_read_grant[e] = alloc_grant[READ_BASE+e];
      o_read_bank[e]  = alloc_bank[READ_BASE+e];
      o_read_port[e]  = alloc_port[READ_BASE+e];
    end
  end

  // Pick the compression of each rank on every bank, from registers alone
  // A compression of rank k takes port k after the writes and reads of its bank, whether or not
  // it is granted, so its word and data reach the pins through one late select instead of through
  // its grant.
  always_comb begin
    ranked_word = '0;
    ranked_data = '0;
    for (int e = 0; e < ENDS; e++) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < PORTS; k++) begin
          logic pick;
          pick = i_compress_valid[e] && i_compress_addr[e][BANK_W-1:0] == BANK_W'(b)
              && i_compress_rank[e] == 2'(k);
          ranked_word[b][k] = ranked_word[b][k] |
              ({BANK_ADDR_W{pick}} & word_of(i_compress_addr[e]));
          ranked_data[b][k] = ranked_data[b][k] | ({ENTRY_W{pick}} & i_compress_data[e]);
        end
      end
    end
  end

  // Shift the ranks past the writes and reads of each bank
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      compress_offset[b] = add_saturated(write_total[b], read_total[b]);
      compress_word[b]   = '0;
      compress_data[b]   = '0;
      if (compress_offset[b] == 2'd0) begin
        compress_word[b] = ranked_word[b];
        compress_data[b] = ranked_data[b];
      end else if (compress_offset[b] == 2'd1) begin
        compress_word[b][1] = ranked_word[b][0];
        compress_data[b][1] = ranked_data[b][0];
      end
    end
  end

  // Drive the bank ports, maintenance alone while idle
  // The maintenance accesses are ORed in rather than selected, because the maintenance request
  // arrives late from the decoder's ports and would otherwise select every pin. Nothing else
  // takes a port while it runs, which the assertions below check.
  always_comb begin
    logic chosen;
    chosen    = 1'b0;
    ram_en    = i_maint_en;
    ram_we    = i_maint_we;
    ram_addr  = i_maint_word;
    ram_wdata = i_maint_data;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        logic                   request_en;
        logic                   request_we;
        logic [BANK_ADDR_W-1:0] request_addr;
        logic [    ENTRY_W-1:0] request_wdata;
        logic                   compress_en;
        request_en    = i_query_en[b][p];
        request_addr  = i_query_word[b][p] | compress_word[b][p];
        request_wdata = compress_data[b][p];
        compress_en   = 1'b0;
        for (int i = 0; i < REQS; i++) begin
          chosen = alloc_grant[i] && alloc_bank[i] == BANK_W'(b) && alloc_port[i] == p[0];
          if (i < COMPRESS_BASE) begin
            request_en   = request_en | chosen;
            request_addr = request_addr | ({BANK_ADDR_W{chosen}} & alloc_word[i]);
          end else begin
            compress_en = compress_en | chosen;
          end
        end
        // Drop a compression in a flush at the last gate, because the flush comes from the
        // decoder's ports
        request_en = request_en | (compress_en && !i_flush);
        request_we = compress_en && !i_flush;
        // The writes were given their ports in the cycle before, so the pins see their registers
        if (i_write_en[b][p]) begin
          request_en    = 1'b1;
          request_we    = 1'b1;
          request_addr  = i_write_word[b][p];
          request_wdata = i_write_data[b][p];
        end
        ram_en[b][p]    = ram_en[b][p] | request_en;
        ram_we[b][p]    = ram_we[b][p] | request_we;
        ram_addr[b][p]  = ram_addr[b][p] | request_addr;
        ram_wdata[b][p] = ram_wdata[b][p] | request_wdata;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [BANKS-1:0][PORTS-1:0][REQS-1:0] port_grants;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < REQS; i++) begin
          port_grants[b][p][i] = alloc_grant[i] && alloc_bank[i] == BANK_W'(b)
              && alloc_port[i] == p[0];
        end
      end
    end
  end

  logic [BANKS-1:0][PORTS-1:0] compress_pins_right;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        compress_pins_right[b][p] = 1'b1;
        for (int e = 0; e < ENDS; e++) begin
          if (alloc_grant[COMPRESS_BASE+e] && alloc_bank[COMPRESS_BASE+e] == BANK_W'(b)
              && alloc_port[COMPRESS_BASE+e] == p[0] && !i_write_en[b][p]
              && (ram_addr[b][p] != alloc_word[COMPRESS_BASE+e]
              || ram_wdata[b][p] != i_compress_data[e])) begin
            compress_pins_right[b][p] = 1'b0;
          end
        end
      end
    end
  end

  a_compress_pins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) compress_pins_right == '1)
  else $error("root table compression granted with another word or data on its port");

  a_compress_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_compress_valid != '0 |-> i_query_en == '0)
  else $error("root table compression beside a query read");

  a_maintenance_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_maintenance |-> alloc_req == '0 && i_query_en == '0 && i_write_en == '0
      && i_query_word == '0)
  else $error("root table bank request while maintenance owns the ports");

  a_maintenance_quiet :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_maintenance |-> i_maint_en == '0 && i_maint_we == '0 && i_maint_word == '0
      && i_maint_data == '0)
  else $error("root table maintenance access outside maintenance");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_assertions
    for (genvar port = 0; port < PORTS; port++) begin : g_port_assertions
      a_one_access_per_port :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_maintenance |-> $onehot0(
          {i_query_en[bank][port], i_write_en[bank][port], port_grants[bank][port]}
      ))
      else $error("root table bank %0d port %0d given to two accesses", bank, port);
    end

    a_no_word_both_ports :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        ram_en[bank][0] && ram_en[bank][1] && ram_we[bank][0] && ram_we[bank][1]
        |-> ram_addr[bank][0] != ram_addr[bank][1])
    else $error("root table bank %0d writes one word on both ports", bank);

    a_no_read_during_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !i_maintenance && ram_en[bank][0] && ram_en[bank][1] && (ram_we[bank][0] != ram_we[bank][1])
        |-> ram_addr[bank][0] != ram_addr[bank][1])
    else $error("root table bank %0d reads and writes one word in one cycle", bank);
  end
`endif

endmodule
