// Ambert-QEC shared types

package amb_pkg;

  // Code size
  localparam int unsigned MIN_DISTANCE = 3;
  localparam int unsigned MAX_DISTANCE = 11;
  localparam int unsigned DIST_W = 4;
  localparam int unsigned MAX_DATA = MAX_DISTANCE * MAX_DISTANCE;
  localparam int unsigned MAX_ANC = (MAX_DATA - 1) / 2;
  localparam int unsigned MAX_QUBITS = 2 * MAX_DATA - 1;
  localparam int unsigned DATA_W = 7;
  localparam int unsigned ANC_W = 6;
  localparam int unsigned QUBIT_W = 8;

  // Stabilizer types
  localparam int unsigned STAB_TYPES = 2;
  typedef enum logic {
    TYPE_X = 1'b0,
    TYPE_Z = 1'b1
  } stab_type_e;

  // Measurement and initialisation basis
  typedef enum logic {
    BASIS_Z = 1'b0,
    BASIS_X = 1'b1
  } basis_e;

  // Rounds and queue
  localparam int unsigned ROUND_W = 32;
  localparam int unsigned QUEUE_ROUNDS = 256;
  localparam int unsigned QUEUE_ADDR_W = 8;
  localparam int unsigned DEPTH_W = 9;

  // Frame format
  localparam int unsigned WORD_W = 32;
  localparam logic [7:0] FRAME_MAGIC = 8'hA5;
  localparam int unsigned HDR_TYPE_LSB = 0;
  localparam int unsigned HDR_TYPE_W = 4;
  localparam int unsigned HDR_DIST_LSB = 8;
  localparam int unsigned HDR_BASIS_BIT = 12;
  localparam int unsigned HDR_MAGIC_LSB = 24;
  localparam logic [HDR_TYPE_W-1:0] FRAME_ROUND = 4'h1;
  localparam logic [HDR_TYPE_W-1:0] FRAME_FINAL = 4'h2;
  localparam int unsigned SYND_WORDS_MAX = (MAX_DATA + WORD_W - 1) / WORD_W;
  localparam int unsigned FLAG_WORDS_MAX = (MAX_QUBITS + WORD_W - 1) / WORD_W;
  localparam int unsigned FRAME_WORDS_MAX = 3 + SYND_WORDS_MAX + 2 * FLAG_WORDS_MAX;

  // Window and graph geometry
  localparam int unsigned LAYER_W = 5;
  localparam int unsigned MAX_LAYERS = 2 * MAX_DISTANCE;
  localparam int unsigned ANC_SLOTS = 1 << ANC_W;
  localparam int unsigned NODE_W = LAYER_W + ANC_W;
  localparam int unsigned NODE_COUNT = MAX_LAYERS * ANC_SLOTS;
  localparam logic [NODE_W-1:0] BOUNDARY_NODE = {LAYER_W'(MAX_LAYERS), ANC_W'(0)};
  localparam int unsigned LANES = 4;
  localparam int unsigned EPOCH_W = 3;
  // Tag of the root table and the forest: the window's epoch above the pass
  localparam int unsigned TAG_W = EPOCH_W + 1;

  // Ancilla rows of one stabilizer type
  localparam int unsigned GEOM_ROW_W = 4;
  localparam int unsigned GEOM_COL_W = 3;
  typedef struct packed {
    logic [DIST_W-1:0]     distance;
    logic [GEOM_COL_W-1:0] width;
    logic [GEOM_ROW_W-1:0] last_row;
    logic [ANC_W-1:0]      anc_count;
  } geom_shape_t;

  typedef struct packed {
    logic [GEOM_ROW_W-1:0] row;
    logic [GEOM_COL_W-1:0] column;
  } geom_pos_t;

  // Position of the next ancilla in raster order
  function automatic geom_pos_t geom_step(geom_pos_t pos, logic [GEOM_COL_W-1:0] width);
    geom_pos_t next;
    next = pos;
    if (pos.column == width - 1'b1) begin
      next.row    = pos.row + 1'b1;
      next.column = '0;
    end else begin
      next.column = pos.column + 1'b1;
    end
    return next;
  endfunction

  // Edge slots of a node
  localparam int unsigned SLOT_COUNT = 7;
  localparam int unsigned SLOT_W = 3;
  localparam int unsigned SPACE_SLOTS = 4;
  typedef enum logic [SLOT_W-1:0] {
    SLOT_NW    = 3'd0,
    SLOT_NE    = 3'd1,
    SLOT_SW    = 3'd2,
    SLOT_SE    = 3'd3,
    SLOT_BOUND = 3'd4,
    SLOT_DOWN  = 3'd5,
    SLOT_UP    = 3'd6
  } slot_e;

  // Tree-edge code of a BOUND fusion whose weight the second boundary qubit set, reported only
  // where a correction names the qubit to mark
  localparam logic [SLOT_W-1:0] SLOT_BOUND_SECOND = 3'd7;

  // Edge flag codes of the queue record and the node store
  localparam int unsigned CODE_W = 2;
  localparam logic [CODE_W-1:0] CODE_ERASED = 2'd0;
  localparam logic [CODE_W-1:0] CODE_LEAKED = 2'd1;
  localparam logic [CODE_W-1:0] CODE_NORMAL = 2'd2;

  // Calibrated edge weights in half-edges
  localparam int unsigned WEIGHT_W = 4;
  localparam logic [WEIGHT_W-1:0] WEIGHT_RESET = 4'd2;
  localparam logic [WEIGHT_W-1:0] CORR_WEIGHT_RESET = 4'd1;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned CAL_TIME_ENTRIES = 2 * MAX_ANC;

  // Weight of an edge end after its flag code
  function automatic logic [WEIGHT_W-1:0] flag_weight(logic [CODE_W-1:0] code,
                                                      logic [WEIGHT_W-1:0] weight);
    case (code)
      CODE_ERASED: return '0;
      CODE_LEAKED: return (weight >> 1) + WEIGHT_W'(weight[0]);
      default:     return weight;
    endcase
  endfunction

  // Active calibration table, indexed by the frame format's qubit numbering and, for the
  // correlated weights, by stabilizer type
  typedef struct packed {
    logic [STAB_TYPES-1:0][WEIGHT_W-1:0]       correlated;
    logic [CAL_TIME_ENTRIES-1:0][WEIGHT_W-1:0] time_anc;
    logic [MAX_DATA-1:0][WEIGHT_W-1:0]         data_z;
    logic [MAX_DATA-1:0][WEIGHT_W-1:0]         data_x;
  } cal_table_t;
  localparam int unsigned CAL_TABLE_W = $bits(cal_table_t);

  // Reset table: every weight 2, every correlated weight 1
  localparam cal_table_t CAL_TABLE_RESET = '{
      correlated: {STAB_TYPES{CORR_WEIGHT_RESET}},
      time_anc: {CAL_TIME_ENTRIES{WEIGHT_RESET}},
      data_z: {MAX_DATA{WEIGHT_RESET}},
      data_x: {MAX_DATA{WEIGHT_RESET}}
  };

  // Expanded weights of one ancilla: one per slot, and the second boundary qubit
  typedef struct packed {
    logic [WEIGHT_W-1:0]                 second;
    logic [SLOT_COUNT-1:0][WEIGHT_W-1:0] slot;
  } cal_row_t;
  typedef cal_row_t [MAX_ANC-1:0] cal_rows_t;

  // Node store entry
  localparam int unsigned COUNT_W = 4;
  typedef struct packed {
    logic [EPOCH_W-1:0]                 epoch;
    logic                               pass;
    logic                               mark2;
    logic [SPACE_SLOTS:0]               mark;
    logic                               defect;
    logic [SLOT_COUNT-1:0][CODE_W-1:0]  code;
    logic [CODE_W-1:0]                  code2;
    logic [SLOT_COUNT-1:0][COUNT_W-1:0] count;
    logic [SLOT_COUNT-1:0]              fused;
  } node_entry_t;
  localparam int unsigned NODE_ENTRY_W = $bits(node_entry_t);

  // Correlated decoding marks
  localparam int unsigned MARK_LIST_SIZE = 256;
  typedef struct packed {
    logic [LAYER_W-1:0] layer;
    logic [DATA_W-1:0]  qubit;
  } mark_t;

  typedef struct packed {
    logic overflow;
    logic applied;
  } mark_status_t;

  // Nodes of a marked qubit's edge: one ancilla and BOUND for a boundary qubit, with second set
  // for the second boundary qubit of its ancilla, else both ancillas
  typedef struct packed {
    logic                   pair;
    logic                   second;
    logic [1:0][ANC_W-1:0]  anc;
    logic [1:0][SLOT_W-1:0] slot;
  } mark_geom_t;

  // Round status
  typedef enum logic [1:0] {
    ROUND_NORMAL = 2'd0,
    ROUND_ERASED = 2'd1,
    ROUND_FINAL  = 2'd2
  } round_status_e;

  // Ingest to detection
  typedef struct packed {
    logic [ROUND_W-1:0]    round;
    round_status_e         status;
    basis_e                basis;
    logic [MAX_ANC-1:0]    synd_x;
    logic [MAX_ANC-1:0]    synd_z;
    logic [MAX_DATA-1:0]   data_bits;
    logic [MAX_QUBITS-1:0] leak;
    logic [MAX_QUBITS-1:0] erase;
  } round_rec_t;

  // Detection of one type
  typedef struct packed {
    round_status_e                  status;
    basis_e                         basis;
    logic                           raw_parity;
    logic [MAX_ANC-1:0]             events;
    logic [MAX_ANC-1:0][CODE_W-1:0] time_code;
    logic [MAX_ANC-1:0]             hot;
    logic [MAX_DATA-1:0]            data_leak;
    logic [MAX_DATA-1:0]            data_erase;
  } detect_out_t;

  // Syndrome queue record
  typedef struct packed {
    round_status_e                  status;
    basis_e                         basis;
    logic                           raw_parity;
    logic [MAX_ANC-1:0]             events_x;
    logic [MAX_ANC-1:0]             events_z;
    logic [MAX_ANC-1:0][CODE_W-1:0] time_code_x;
    logic [MAX_ANC-1:0][CODE_W-1:0] time_code_z;
    logic [MAX_DATA-1:0]            data_leak;
    logic [MAX_DATA-1:0]            data_erase;
  } queue_rec_t;
  localparam int unsigned QUEUE_REC_W = $bits(queue_rec_t);

  // Window to decoder, one layer
  typedef struct packed {
    logic [LAYER_W-1:0]              layer;
    logic [MAX_ANC-1:0]              events;
    logic [MAX_ANC-1:0][CODE_W-1:0]  time_code;
    logic [MAX_DATA-1:0][CODE_W-1:0] space_code;
  } layer_load_t;

  // Window shape for a decoder
  typedef struct packed {
    logic [LAYER_W-1:0] layers;
    logic               bottom_open;
    logic               top_open;
  } window_shape_t;

  // Classes of the two clusters that a union joined: active, or inactive other than B and a lone
  // node without a defect
  typedef struct packed {
    logic inactive;
    logic active;
  } joined_t;

  // Decoder corrections
  typedef enum logic [1:0] {
    CORR_SPACE  = 2'd0,
    CORR_TIME   = 2'd1,
    CORR_MARKER = 2'd2
  } corr_kind_e;

  typedef struct packed {
    corr_kind_e         kind;
    logic [LAYER_W-1:0] layer;
    logic [DATA_W-1:0]  index;
  } correction_t;

  typedef enum logic [1:0] {
    DECODE_OK     = 2'd0,
    DECODE_CAPPED = 2'd1
  } decode_status_e;

  // Trace port
  typedef struct packed {
    corr_kind_e         kind;
    logic [ROUND_W-1:0] round;
    logic [DATA_W-1:0]  index;
    mark_status_t       marks;
    logic [GEN_W-1:0]   generation;
  } trace_t;

  // Feed-forward
  localparam int unsigned FF_TAG_W = 8;
  localparam int unsigned FF_FIFO_DEPTH = 16;
  localparam int unsigned OBS_HISTORY = 256;
  typedef enum logic [1:0] {
    FF_OK      = 2'd0,
    FF_LOST    = 2'd1,
    FF_EXPIRED = 2'd2,
    FF_INVALID = 2'd3
  } ff_status_e;

  // Backlog monitor
  localparam int unsigned THROTTLE_LEVELS = 4;
  localparam int unsigned THROTTLE_W = 3;
  localparam int unsigned CYCLE_W = 16;
  localparam int unsigned AVG_SHIFT_W = 3;

  typedef enum logic [2:0] {
    STALL_NONE     = 3'd0,
    STALL_LOST     = 3'd1,
    STALL_DISABLED = 3'd2,
    STALL_INIT     = 3'd3,
    STALL_NO_LINK  = 3'd4,
    STALL_DEPTH    = 3'd5,
    STALL_TIME     = 3'd6
  } stall_reason_e;

  // Patch-lost causes
  localparam int unsigned LOST_CAUSES = 5;
  localparam int unsigned LOST_OVERFLOW = 0;
  localparam int unsigned LOST_BUDGET = 1;
  localparam int unsigned LOST_CAPPED = 2;
  localparam int unsigned LOST_LINK = 3;
  localparam int unsigned LOST_START = 4;

  // Register file
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

endpackage
