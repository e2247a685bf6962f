// Peeling engine types

package amb_peel_pkg;
  import amb_pkg::TAG_W, amb_pkg::NODE_W, amb_pkg::SLOT_W, amb_pkg::LAYER_W, amb_pkg::ANC_W;
  import amb_pkg::MAX_LAYERS, amb_pkg::ANC_SLOTS, amb_pkg::SPACE_SLOTS;
  import amb_pkg::SLOT_UP, amb_pkg::SLOT_DOWN;

  localparam int unsigned PEEL_BANKS = 4;
  localparam int unsigned PEEL_BANK_W = 2;
  localparam int unsigned PEEL_PORTS = 2;
  localparam int unsigned DEGREE_W = 3;

  // Forest entry of a node
  typedef struct packed {
    logic [TAG_W-1:0]    epoch;
    logic [DEGREE_W-1:0] degree;
    logic [SLOT_W-1:0]   slots;
    logic                defect;
  } forest_t;
  localparam int unsigned FOREST_W = $bits(forest_t);

  typedef struct packed {
    logic [NODE_W-1:0] node;
    logic [SLOT_W-1:0] slot;
    logic [NODE_W-1:0] other;
  } tree_edge_t;

  typedef struct packed {
    logic              valid;
    logic [NODE_W-1:0] node;
    forest_t           data;
  } forest_write_t;

  // Node map with one bit per ancilla slot of each layer
  typedef logic [MAX_LAYERS-1:0][ANC_SLOTS-1:0] node_map_t;

  function automatic logic [SLOT_W-1:0] opposite(logic [SLOT_W-1:0] slot);
    if (slot < SLOT_W'(SPACE_SLOTS)) begin
      return SLOT_W'(SPACE_SLOTS - 1) - slot;
    end
    return (slot == SLOT_DOWN) ? SLOT_UP : SLOT_DOWN;
  endfunction

  function automatic forest_t default_forest(logic [TAG_W-1:0] epoch, logic defect);
    forest_t entry;
    entry.epoch  = epoch;
    entry.degree = '0;
    entry.slots  = '0;
    entry.defect = defect;
    return entry;
  endfunction

  // Entry as the current window sees it: a stale tag reads as the default
  function automatic forest_t current_forest(forest_t read, logic [TAG_W-1:0] epoch);
    return (read.epoch == epoch) ? read : default_forest(epoch, 1'b0);
  endfunction

  // Newest value of a node: recent writes over the read data, the lowest index newest
  function automatic forest_t newest(logic [NODE_W-1:0] node, forest_t read,
                                     forest_write_t [3:0] writes);
    forest_t result;
    result = read;
    for (int k = 3; k >= 0; k--) begin
      if (writes[k].valid && writes[k].node == node) begin
        result = writes[k].data;
      end
    end
    return result;
  endfunction

  // Bit of a node in a map. Layers past the last read as zero through padding, so that
  // every value of the layer field indexes a defined bit.
  function automatic logic node_bit(node_map_t map, logic [NODE_W-1:0] node);
    logic [(1 << LAYER_W)-1:0][ANC_SLOTS-1:0] padded;
    padded                 = '0;
    padded[MAX_LAYERS-1:0] = map;
    return padded[node[NODE_W-1:ANC_W]][node[ANC_W-1:0]];
  endfunction

endpackage
