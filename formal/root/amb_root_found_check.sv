// Roots handed from the find stage to the resolve

module amb_root_found_check #(
    parameter  int unsigned              LANES    = 2,
    parameter  int unsigned              NODES    = 16,
    localparam int unsigned              ADDR_W   = $clog2(NODES) + 1,
    localparam int unsigned              ENDS     = 2 * LANES,
    localparam int unsigned              TOTAL_W  = $clog2(ENDS * NODES + 1),
    localparam logic        [ADDR_W-1:0] BOUNDARY = ADDR_W'(NODES)
) (
    input  logic [LANES-1:0]             i_lane,
    input  logic [LANES-1:0]             i_query,
    // Roots as the find stage hands them over
    input  logic [ ENDS-1:0][ADDR_W-1:0] i_found_addr,
    input  logic [ ENDS-1:0][ADDR_W-1:0] i_found_size,
    input  logic [ ENDS-1:0]             i_found_parity,
    input  logic [ ENDS-1:0]             i_found_capped,
    // Roots of the ends in the table as it stands before the group
    input  logic [ ENDS-1:0][ADDR_W-1:0] i_current_addr,
    input  logic [ ENDS-1:0][ADDR_W-1:0] i_current_size,
    input  logic [ ENDS-1:0]             i_current_parity,
    input  logic [ ENDS-1:0]             i_current_capped,
    // Unions of the group resolved last, and the roots that their winners ended at
    input  logic                         i_last_valid,
    input  logic [LANES-1:0]             i_last_tree,
    input  logic [LANES-1:0][ADDR_W-1:0] i_last_loser,
    input  logic [LANES-1:0][ADDR_W-1:0] i_last_winner,
    input  logic [LANES-1:0][ADDR_W-1:0] i_last_closed_addr,
    input  logic [LANES-1:0][ADDR_W-1:0] i_last_closed_size,
    input  logic [LANES-1:0]             i_last_closed_parity,
    input  logic [LANES-1:0]             i_last_closed_capped,
    // Conditions, each over the ends that the group uses
    output logic                         o_in_table,
    output logic                         o_sizes_count,
    output logic                         o_roots_agree,
    output logic                         o_roots_left,
    output logic                         o_found_ok,
    output logic                         o_ok
);

  // Two roots that name one cluster, whose fields count only away from B
  function automatic logic same_root(logic [ADDR_W-1:0] addr_a, logic [ADDR_W-1:0] size_a,
                                     logic parity_a, logic capped_a, logic [ADDR_W-1:0] addr_b,
                                     logic [ADDR_W-1:0] size_b, logic parity_b, logic capped_b);
    return addr_a == addr_b && (addr_a == BOUNDARY
        || (size_a == size_b && parity_a == parity_b && capped_a == capped_b));
  endfunction

  logic [ENDS-1:0] used;

  // Select the ends in use: both of a union, the first of a query
  always_comb begin
    for (int e = 0; e < ENDS; e++) begin
      used[e] = i_lane[e/2] && (e % 2 == 0 || !i_query[e/2]);
    end
  end

  // Check each used end against the others and against the last group
  always_comb begin
    logic               seen;
    logic               stale;
    logic [TOTAL_W-1:0] total;
    o_in_table    = 1'b1;
    o_sizes_count = 1'b1;
    o_roots_agree = 1'b1;
    o_roots_left  = 1'b1;
    o_found_ok    = 1'b1;
    total         = '0;
    for (int e = 0; e < ENDS; e++) begin
      if (used[e]) begin
        if (i_current_addr[e] > BOUNDARY || i_found_addr[e] > BOUNDARY) begin
          o_in_table = 1'b0;
        end

        // Sizes count nodes, so the roots of one group hold no more than the table
        seen = 1'b0;
        for (int k = 0; k < ENDS; k++) begin
          if (k < e && used[k] && i_current_addr[k] == i_current_addr[e]) begin
            seen = 1'b1;
            if (!same_root(
                    i_current_addr[k],
                    i_current_size[k],
                    i_current_parity[k],
                    i_current_capped[k],
                    i_current_addr[e],
                    i_current_size[e],
                    i_current_parity[e],
                    i_current_capped[e]
                )) begin
              o_roots_agree = 1'b0;
            end
          end
        end
        if (i_current_addr[e] != BOUNDARY) begin
          if (i_current_size[e] == 0 || i_current_size[e] > ADDR_W'(NODES)) begin
            o_sizes_count = 1'b0;
          end
          if (!seen) begin
            total = total + TOTAL_W'(i_current_size[e]);
          end
        end

        // A current root is none that the last group made lose, and carries what it left
        // A found root is the current one, or one that the last group joined and that was read
        // before the group's writes landed.
        stale = 1'b0;
        for (int j = 0; j < LANES; j++) begin
          if (i_last_valid && i_last_tree[j]) begin
            if (i_current_addr[e] == i_last_loser[j]) begin
              o_roots_left = 1'b0;
            end
            if (i_current_addr[e] == i_last_closed_addr[j] && !same_root(
                    i_current_addr[e],
                    i_current_size[e],
                    i_current_parity[e],
                    i_current_capped[e],
                    i_last_closed_addr[j],
                    i_last_closed_size[j],
                    i_last_closed_parity[j],
                    i_last_closed_capped[j]
                )) begin
              o_roots_left = 1'b0;
            end
            if ((i_found_addr[e] == i_last_loser[j] || i_found_addr[e] == i_last_winner[j])
                && i_current_addr[e] == i_last_closed_addr[j]) begin
              stale = 1'b1;
            end
          end
        end
        if (!stale && !same_root(
                i_found_addr[e],
                i_found_size[e],
                i_found_parity[e],
                i_found_capped[e],
                i_current_addr[e],
                i_current_size[e],
                i_current_parity[e],
                i_current_capped[e]
            )) begin
          o_found_ok = 1'b0;
        end
      end
    end
    if (total > TOTAL_W'(NODES)) begin
      o_sizes_count = 1'b0;
    end
    o_ok = o_in_table && o_sizes_count && o_roots_agree && o_roots_left && o_found_ok;
  end

endmodule
