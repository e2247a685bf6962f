// Frontier check against the root table

module tb_front_check
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::ANC_W, amb_pkg::NODE_W;
  import amb_pkg::NODE_COUNT, amb_pkg::BOUNDARY_NODE, amb_pkg::TAG_W;
#(
    parameter  int unsigned BANKS      = 4,
    localparam int unsigned BANK_WORDS = NODE_COUNT / BANKS,
    localparam int unsigned ENTRY_W    = TAG_W + 2 * NODE_W + 2,
    localparam int unsigned STEPS_MAX  = 64
) (
    input logic                                               i_clk,
    input logic                                               i_rst_n,
    input logic                                               i_flush,
    // Pulse when the frontier of a pass is final, and when growth ends
    input logic                                               i_check,
    input logic [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              i_cand,
    input logic [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              i_front,
    input logic [MAX_LAYERS-1:0][ ANC_SLOTS-1:0]              i_anchor,
    input logic [     TAG_W-1:0]                              i_epoch,
    // Root table words and whether a union is still on its way into them
    input logic                                               i_table_busy,
    input logic [     BANKS-1:0][BANK_WORDS-1:0][ENTRY_W-1:0] i_table
);

  typedef struct packed {
    logic [TAG_W-1:0]  epoch;
    logic [NODE_W-1:0] parent;
    logic [NODE_W-1:0] size;
    logic              parity;
    logic              capped;
  } entry_t;

  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] cand_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] front_r;
  logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] anchor_r;
  logic [     TAG_W-1:0]                epoch_r;
  logic [           1:0]                pending_r;
  int                                   checked;
  int                                   nodes;
  int                                   failures;

  initial begin
    checked  = 0;
    nodes    = 0;
    failures = 0;
  end

  // Entry of a node, a stale tag reading as a root of its own
  function automatic entry_t entry_of(logic [NODE_W-1:0] node);
    entry_t entry;
    entry = entry_t'(i_table[node%BANKS][node/BANKS]);
    if (entry.epoch != epoch_r) begin
      entry = '{epoch: epoch_r, parent: node, size: NODE_W'(1), parity: 1'b0, capped: 1'b0};
    end
    return entry;
  endfunction

  // Follow the parents of a node to its root
  function automatic logic [NODE_W-1:0] root_of(logic [NODE_W-1:0] node);
    logic   [NODE_W-1:0] current;
    entry_t              entry;
    current = node;
    for (int step = 0; step < STEPS_MAX; step++) begin
      if (current == BOUNDARY_NODE) begin
        return current;
      end
      entry = entry_of(current);
      if (entry.parent == current) begin
        return current;
      end
      current = entry.parent;
    end
    $error("front check: node %0d has no root within %0d steps", node, STEPS_MAX);
    return current;
  endfunction

  // Compare every candidate's frontier bit with the activity of its cluster, and the anchors
  // with the roots of the odd capped clusters
  task automatic check_front();
    logic   [MAX_LAYERS-1:0][ANC_SLOTS-1:0] anchors;
    logic   [    NODE_W-1:0]                node;
    logic   [    NODE_W-1:0]                root;
    entry_t                                 entry;
    logic                                   active;
    logic                                   capped_odd;
    int                                     errors;
    errors  = 0;
    anchors = '0;
    for (int r = 0; r < MAX_LAYERS; r++) begin
      for (int a = 0; a < ANC_SLOTS; a++) begin
        node = {r[NODE_W-ANC_W-1:0], a[ANC_W-1:0]};
        if (!cand_r[r][a]) begin
          if (front_r[r][a]) begin
            errors++;
            $error("front check: node %0d grows but is no candidate", node);
          end
          continue;
        end
        nodes++;
        root       = root_of(node);
        entry      = entry_of(root);
        active     = root != BOUNDARY_NODE && entry.parity && !entry.capped;
        capped_odd = root != BOUNDARY_NODE && entry.parity && entry.capped;
        if (root == BOUNDARY_NODE) begin
          errors++;
          $error("front check: candidate %0d is in the cluster of B", node);
        end

        // A node becomes a candidate through its defect or a fusion, never alone without a defect
        if (root == node && entry.size == NODE_W'(1) && !entry.parity) begin
          errors++;
          $error("front check: candidate %0d is a lone node without a defect", node);
        end
        if (front_r[r][a] != active) begin
          errors++;
          $error("front check: node %0d has frontier bit %b, its cluster at root %0d is %s", node,
                 front_r[r][a], root, active ? "active" : "inactive");
        end
        if (capped_odd) begin
          anchors[root[NODE_W-1:ANC_W]][root[ANC_W-1:0]] = 1'b1;
        end
      end
    end
    if (anchors != anchor_r) begin
      errors++;
      $error("front check: anchors differ from the roots of the odd capped clusters");
    end
    checked++;
    failures += (errors > 0) ? 1 : 0;

    // Stop at the first failed frontier, because every later window inherits its clusters
    if (errors > 0) begin
      $fatal(1, "front check failed at frontier %0d", checked);
    end
  endtask

  // Take the bitmaps a cycle after the pulse, when the results of the pulse's cycle are in them,
  // and check them a cycle later, once the last union's writes have landed
  always @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pending_r <= '0;
    end else begin
      pending_r <= {pending_r[0], i_check};
      if (pending_r[0]) begin
        cand_r   <= i_cand;
        front_r  <= i_front;
        anchor_r <= i_anchor;
        epoch_r  <= i_epoch;
      end
      if (pending_r[1]) begin
        if (i_table_busy) begin
          $error("front check: a union is in flight, so the frontier cannot be checked");
        end else begin
          check_front();
        end
      end
    end
  end

  task automatic report(string prefix);
    $display("%s: front check, %0d frontiers of %0d candidates checked, %0d failed", prefix,
             checked, nodes, failures);
  endtask

endmodule
