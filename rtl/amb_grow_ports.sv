// Node store port allocation of the growth lanes

module amb_grow_ports
  import amb_pkg::NODE_W, amb_pkg::SLOT_COUNT, amb_pkg::NODE_COUNT;
  import amb_pkg::node_entry_t, amb_pkg::NODE_ENTRY_W;
#(
    parameter  int unsigned LANES       = amb_pkg::LANES,
    parameter  int unsigned GROUPS      = 1,
    localparam int unsigned READS       = SLOT_COUNT + 1,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned ENTRY_W     = NODE_ENTRY_W
) (
    input  logic                                                              i_clk,
    input  logic                                                              i_rst_n,
    // Writes of the post stage
    input  logic                                                              i_write_valid,
    input  logic        [ LANES-1:0]                                          i_write_lane,
    input  logic        [ LANES-1:0][NODE_W-1:0]                              i_write_node,
    input  node_entry_t [ LANES-1:0]                                          i_write_entry,
    output logic        [ LANES-1:0]                                          o_write_grant,
    // Reads of the groups in the read stage, oldest first
    input  logic        [GROUPS-1:0]                                          i_read_valid,
    input  logic        [GROUPS-1:0][ LANES-1:0][      READS-1:0]             i_read_need,
    input  logic        [GROUPS-1:0][ LANES-1:0][      READS-1:0][NODE_W-1:0] i_read_node,
    output logic        [GROUPS-1:0][ LANES-1:0][      READS-1:0]             o_read_grant,
    output logic        [GROUPS-1:0][ LANES-1:0][      READS-1:0][BANK_W-1:0] o_read_bank,
    output logic        [GROUPS-1:0][ LANES-1:0][      READS-1:0]             o_read_port,
    // Node store
    output logic        [ BANKS-1:0][ PORTS-1:0]                              o_acc_en,
    output logic        [ BANKS-1:0][ PORTS-1:0]                              o_acc_we,
    output logic        [ BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0]             o_acc_word,
    output logic        [ BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0]             o_acc_wdata
);

  localparam int unsigned GROUP_REQS = LANES * READS;
  localparam int unsigned REQS = LANES + GROUPS * GROUP_REQS;

  logic [REQS-1:0]                  alloc_req;
  logic [REQS-1:0][     BANK_W-1:0] alloc_bank;
  logic [REQS-1:0][BANK_ADDR_W-1:0] alloc_word;
  logic [REQS-1:0][            1:0] alloc_rank;
  logic [REQS-1:0]                  alloc_grant;
  logic [REQS-1:0]                  alloc_port;

  // Rank each request among the earlier ones on its bank, saturated at two
  // A prefix scan keeps the port allocation a few gates deep for any number of requests. It is
  // written on whole vectors (at least one, at least two) so that simulation steps a level at once.
  function automatic logic [REQS-1:0][1:0] bank_rank(logic [REQS-1:0] req,
                                                     logic [REQS-1:0][BANK_W-1:0] bank);
    logic [REQS-1:0][1:0] rank;
    logic [REQS-1:0]      on_bank;
    logic [REQS-1:0]      one;
    logic [REQS-1:0]      two;
    rank = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int i = 0; i < REQS; i++) begin
        on_bank[i] = (bank[i] == BANK_W'(b));
      end
      one = req & on_bank;
      two = '0;
      for (int span = 1; span < REQS; span = 2 * span) begin
        two = two | (two << span) | (one & (one << span));
        one = one | (one << span);
      end
      one = one << 1;
      two = two << 1;
      for (int i = 0; i < REQS; i++) begin
        if (on_bank[i]) begin
          rank[i] = {two[i], one[i]};
        end
      end
    end
    return rank;
  endfunction

  // Collect the requests: writes first, then reads by group, lane and slot
  always_comb begin
    alloc_req  = '0;
    alloc_bank = '0;
    alloc_word = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      alloc_req[lane]  = i_write_valid && i_write_lane[lane];
      alloc_bank[lane] = i_write_node[lane][BANK_W-1:0];
      alloc_word[lane] = BANK_ADDR_W'(i_write_node[lane] >> BANK_W);
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          alloc_req[LANES+g*GROUP_REQS+lane*READS+k] = i_read_valid[g] && i_read_need[g][lane][k];
          alloc_bank[LANES+g*GROUP_REQS+lane*READS+k] = i_read_node[g][lane][k][BANK_W-1:0];
          alloc_word[LANES+g*GROUP_REQS+lane*READS+k] =
              BANK_ADDR_W'(i_read_node[g][lane][k] >> BANK_W);
        end
      end
    end
  end

  assign alloc_rank = bank_rank(alloc_req, alloc_bank);

  always_comb begin
    for (int i = 0; i < REQS; i++) begin
      alloc_grant[i] = alloc_req[i] && !alloc_rank[i][1];
      alloc_port[i]  = alloc_rank[i][0];
    end
    for (int lane = 0; lane < LANES; lane++) begin
      o_write_grant[lane] = alloc_grant[lane];
    end
    for (int g = 0; g < GROUPS; g++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        for (int k = 0; k < READS; k++) begin
          o_read_grant[g][lane][k] = alloc_grant[LANES+g*GROUP_REQS+lane*READS+k];
          o_read_bank[g][lane][k]  = alloc_bank[LANES+g*GROUP_REQS+lane*READS+k];
          o_read_port[g][lane][k]  = alloc_port[LANES+g*GROUP_REQS+lane*READS+k];
        end
      end
    end
  end

  // Drive the node store ports
  always_comb begin
    o_acc_en    = '0;
    o_acc_we    = '0;
    o_acc_word  = '0;
    o_acc_wdata = '0;
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < REQS; i++) begin
          if (alloc_grant[i] && alloc_bank[i] == BANK_W'(b) && alloc_port[i] == p[0]) begin
            o_acc_en[b][p]   = 1'b1;
            o_acc_word[b][p] = o_acc_word[b][p] | alloc_word[i];
          end
        end
        for (int lane = 0; lane < LANES; lane++) begin
          if (o_write_grant[lane] && alloc_bank[lane] == BANK_W'(b) && alloc_port[lane] == p[0]) begin
            o_acc_we[b][p]    = 1'b1;
            o_acc_wdata[b][p] = o_acc_wdata[b][p] | i_write_entry[lane];
          end
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [BANKS-1:0][PORTS-1:0][REQS-1:0] port_users;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        for (int i = 0; i < REQS; i++) begin
          port_users[b][p][i] = alloc_grant[i] && alloc_bank[i] == BANK_W'(b)
              && alloc_port[i] == p[0];
        end
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_assertions
    for (genvar p = 0; p < PORTS; p++) begin : g_port_assertions
      a_one_access :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(port_users[b][p]))
      else $error("node store bank %0d port %0d granted twice", b, p);

      a_enable_matches_grant :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          o_acc_en[b][p] == (port_users[b][p] != '0))
      else $error("node store bank %0d port %0d enabled without a grant", b, p);
    end

    // The RAM model returns unknown data for a read and a write of one word in one cycle
    a_no_read_during_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_acc_en[b][0] && o_acc_en[b][1] && o_acc_we[b][0] != o_acc_we[b][1]
        |-> o_acc_word[b][0] != o_acc_word[b][1])
    else $error("node store bank %0d reads a word that it writes in the same cycle", b);

    a_no_double_write :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_acc_we[b][0] && o_acc_we[b][1] |-> o_acc_word[b][0] != o_acc_word[b][1])
    else $error("node store bank %0d writes one word twice", b);
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_assertions
    a_write_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_write_grant[lane] |-> o_acc_we[alloc_bank[lane]][alloc_port[lane]]
        && o_acc_word[alloc_bank[lane]][alloc_port[lane]] == alloc_word[lane]
        && o_acc_wdata[alloc_bank[lane]][alloc_port[lane]] == i_write_entry[lane])
    else $error("write of lane %0d granted on a port that does not carry it", lane);

    a_write_requested :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_write_grant[lane] |-> i_write_valid && i_write_lane[lane])
    else $error("write of lane %0d granted without a request", lane);
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_group_assertions
    for (genvar lane = 0; lane < LANES; lane++) begin : g_group_lane_assertions
      for (genvar k = 0; k < READS; k++) begin : g_read_assertions
        a_read_served :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            o_read_grant[g][lane][k] |-> o_read_bank[g][lane][k] == i_read_node[g][lane][k][BANK_W-1:0]
            && o_acc_en[o_read_bank[g][lane][k]][o_read_port[g][lane][k]]
            && !o_acc_we[o_read_bank[g][lane][k]][o_read_port[g][lane][k]]
            && o_acc_word[o_read_bank[g][lane][k]][o_read_port[g][lane][k]]
            == BANK_ADDR_W'(i_read_node[g][lane][k] >> BANK_W))
        else
          $error(
              "read %0d of lane %0d in group %0d granted on a port that does not serve it",
              k,
              lane,
              g
          );

        a_read_requested :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            o_read_grant[g][lane][k] |-> i_read_valid[g] && i_read_need[g][lane][k])
        else $error("read %0d of lane %0d in group %0d granted without a request", k, lane, g);

        a_read_in_range :
        assert property (@(posedge i_clk) disable iff (!i_rst_n)
            i_read_valid[g] && i_read_need[g][lane][k] |-> i_read_node[g][lane][k] < NODE_W'(NODE_COUNT))
        else $error("read %0d of lane %0d in group %0d outside the node store", k, lane, g);
      end
    end
  end

  a_first_request_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) alloc_req != '0 |-> alloc_grant != '0)
  else $error("node store requests waiting with every port idle");
`endif

endmodule
