// Graph store

module amb_graph
  import amb_pkg::*;
#(
    parameter  stab_type_e  TYPE        = TYPE_X,
    localparam int unsigned BANKS       = 4,
    localparam int unsigned BANK_W      = 2,
    localparam int unsigned PORTS       = 2,
    localparam int unsigned BANK_WORDS  = NODE_COUNT / BANKS,
    localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS),
    localparam int unsigned ENTRY_W     = NODE_ENTRY_W
) (
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic        [     DIST_W-1:0]                              i_distance,
    input  logic        [    EPOCH_W-1:0]                              i_epoch,
    input  logic                                                       i_pass,
    input  logic                                                       i_flush,
    input  cal_rows_t                                                  i_weights,
    // Maintenance, only while idle
    input  logic                                                       i_clear_valid,
    input  logic        [BANK_ADDR_W-1:0]                              i_clear_word,
    input  logic                                                       i_scrub_valid,
    input  logic        [BANK_ADDR_W-1:0]                              i_scrub_word,
    input  logic        [    EPOCH_W-1:0]                              i_scrub_epoch,
    // Layer loads
    input  logic                                                       i_load_valid,
    output logic                                                       o_load_ready,
    input  layer_load_t                                                i_load,
    output logic                                                       o_load_idle,
    output logic        [      BANKS-1:0]                              o_node_valid,
    output logic        [      BANKS-1:0][NODE_W-1:0]                  o_node_addr,
    output logic        [      BANKS-1:0]                              o_node_defect,
    output logic        [      BANKS-1:0]                              o_node_zero,
    // Growth engine access, read data with stale entries as defaults
    input  logic        [      BANKS-1:0][ PORTS-1:0]                  i_acc_en,
    input  logic        [      BANKS-1:0][ PORTS-1:0]                  i_acc_we,
    input  logic        [      BANKS-1:0][ PORTS-1:0][BANK_ADDR_W-1:0] i_acc_word,
    input  logic        [      BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] i_acc_wdata,
    output logic        [      BANKS-1:0][ PORTS-1:0][    ENTRY_W-1:0] o_acc_rdata
);

  localparam int unsigned GROUPS = ANC_SLOTS / BANKS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned DATA_SLOTS = 1 << DATA_W;

  function automatic node_entry_t default_entry(logic [EPOCH_W-1:0] epoch);
    node_entry_t entry;
    entry.epoch  = epoch;
    entry.pass   = 1'b0;
    entry.mark2  = 1'b0;
    entry.mark   = '0;
    entry.defect = 1'b0;
    entry.code   = {SLOT_COUNT{CODE_NORMAL}};
    entry.code2  = CODE_NORMAL;
    entry.count  = '0;
    entry.fused  = '0;
    return entry;
  endfunction

  // Existing space slots and boundary slot of every ancilla at one distance, from the same rules
  // as amb_geom_anc
  // Keep this function out of line coverage, because it is called with constant distances only and
  // folds to a table, so its lines count nothing that the simulation can reach or miss.
  /* verilator coverage_off */
  function automatic logic [MAX_ANC-1:0][SPACE_SLOTS:0] anc_slots_of(int unsigned d);
    logic        [    MAX_ANC-1:0][SPACE_SLOTS:0] slots;
    int unsigned                                  width;
    int unsigned                                  last_row;
    int unsigned                                  row;
    int unsigned                                  column;
    logic                                         odd_row;
    logic                                         top;
    logic                                         bottom;
    logic                                         left_open;
    logic                                         right_open;
    logic        [SPACE_SLOTS-1:0]                bound;
    width    = (TYPE == TYPE_X) ? (d - 1) / 2 : (d + 1) / 2;
    last_row = (TYPE == TYPE_X) ? d : d - 2;
    slots    = '0;
    for (int unsigned a = 0; a < (d * d - 1) / 2; a++) begin
      row        = a / width;
      column     = a % width;
      odd_row    = (TYPE == TYPE_X) ? row[0] : !row[0];
      top        = (row == 0);
      bottom     = (row == last_row);
      left_open  = !(odd_row && column == 0);
      right_open = !(!odd_row && column == width - 1);
      if (TYPE == TYPE_X) begin
        bound = {
          !right_open && !bottom, !left_open && !bottom, !right_open && !top, !left_open && !top
        };
      end else begin
        bound = {bottom && right_open, bottom && left_open, top && right_open, top && left_open};
      end
      slots[a] = {
        bound != '0,
        !bottom && right_open,
        !bottom && left_open,
        !top && right_open,
        !top && left_open
      };
    end
    return slots;
  endfunction

  // Positions of every group's ancillas at one row width, from the same arithmetic as
  // amb_geom_locate and geom_step, so that the table holds exactly what they give
  function automatic geom_pos_t [GROUPS-1:0][BANKS-1:0] group_pos_of(logic [GEOM_COL_W-1:0] width);
    geom_pos_t   [GROUPS-1:0][BANKS-1:0] table_pos;
    geom_pos_t                           step;
    int unsigned                         first;
    int unsigned                         row;
    logic        [ ANC_W-1:0]            row_start;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      first = g * BANKS;
      case (width)
        GEOM_COL_W'(1): row = first;
        GEOM_COL_W'(2): row = first >> 1;
        GEOM_COL_W'(3): row = (first * 86) >> 8;
        GEOM_COL_W'(4): row = first >> 2;
        GEOM_COL_W'(5): row = (first * 52) >> 8;
        default:        row = (first * 43) >> 8;
      endcase
      if (width >= GEOM_COL_W'(1) && width <= GEOM_COL_W'(5)) begin
        row_start = ANC_W'(row * width);
      end else begin
        row_start = ANC_W'(row * 6);
      end
      step.row    = GEOM_ROW_W'(row);
      step.column = GEOM_COL_W'(ANC_W'(first) - row_start);
      for (int unsigned b = 0; b < BANKS; b++) begin
        table_pos[g][b] = step;
        step            = geom_step(step, width);
      end
    end
    return table_pos;
  endfunction
  /* verilator coverage_on */

  // RAM ports
  logic        [      BANKS-1:0][      PORTS-1:0]                  ram_en;
  logic        [      BANKS-1:0][      PORTS-1:0]                  ram_we;
  logic        [      BANKS-1:0][      PORTS-1:0][BANK_ADDR_W-1:0] ram_addr;
  logic        [      BANKS-1:0][      PORTS-1:0][    ENTRY_W-1:0] ram_wdata;
  logic        [      BANKS-1:0][      PORTS-1:0][    ENTRY_W-1:0] ram_rdata;

  // Layer being scanned
  logic                                                            layer_valid_r;
  logic        [    LAYER_W-1:0]                                   layer_r;
  logic        [    MAX_ANC-1:0]                                   events_r;
  logic        [    MAX_ANC-1:0][     CODE_W-1:0]                  time_code_r;
  logic        [    MAX_ANC-1:0][     CODE_W-1:0]                  down_code_r;
  logic        [   MAX_DATA-1:0][     CODE_W-1:0]                  space_code_r;
  logic                                                            layer_first_r;
  logic                                                            below_valid_r;
  logic        [    MAX_ANC-1:0][     CODE_W-1:0]                  below_code;
  logic        [     GROUPS-1:0]                                   table_zero_r;
  logic        [     GROUPS-1:0]                                   pending_r;
  logic        [     GROUPS-1:0]                                   pending_nxt;
  logic        [     GROUPS-1:0]                                   pending_first;
  logic        [     GROUPS-1:0]                                   pending;
  logic                                                            pending_last_r;
  logic                                                            pending_last;
  logic                                                            space_flagged_r;
  logic                                                            load_flagged;
  logic        [    GROUP_W-1:0]                                   group;
  logic                                                            group_valid;
  logic                                                            layer_accept;

  // Ancillas with an edge of table weight 0
  logic        [    MAX_ANC-1:0][  SPACE_SLOTS:0]                  anc_slots;
  logic        [    MAX_ANC-1:0]                                   table_zero;
  logic        [     GROUPS-1:0]                                   table_zero_group;

  // Zero weights of every ancilla, copied from the table
  logic        [    MAX_ANC-1:0][SPACE_SLOTS-1:0]                  space_zero_r;
  logic        [    MAX_ANC-1:0]                                   bound_zero_r;
  logic        [    MAX_ANC-1:0]                                   time_zero_r;

  // Scan stage per bank
  geom_shape_t                                                     shape;
  geom_pos_t   [     GROUPS-1:0][      BANKS-1:0]                  pos_table;
  geom_pos_t   [      BANKS-1:0]                                   pos;
  logic        [      BANKS-1:0][      ANC_W-1:0]                  anc;
  logic        [      BANKS-1:0]                                   anc_valid;
  logic        [      BANKS-1:0]                                   bound_exists;
  logic        [      BANKS-1:0]                                   write_zero;
  logic        [      BANKS-1:0]                                   write_zero_r;
  logic        [      BANKS-1:0][     CODE_W-1:0]                  write_code2;
  logic        [      BANKS-1:0][     CODE_W-1:0]                  write_code2_r;
  logic        [      BANKS-1:0][SPACE_SLOTS-1:0]                  slot_exists;
  logic        [      BANKS-1:0][SPACE_SLOTS-1:0][     DATA_W-1:0] corner_data;
  logic        [      BANKS-1:0][SPACE_SLOTS-1:0]                  corner_bound;
  logic        [ DATA_SLOTS-1:0][     CODE_W-1:0]                  space_code;
  logic                                                            write_valid_r;
  logic        [    LAYER_W-1:0]                                   write_layer_r;
  logic        [      BANKS-1:0]                                   write_anc_valid_r;
  logic        [      BANKS-1:0][      ANC_W-1:0]                  write_anc_r;
  logic        [      BANKS-1:0]                                   write_defect_r;
  logic        [      BANKS-1:0][ SLOT_COUNT-1:0][     CODE_W-1:0] write_code_r;
  logic        [      BANKS-1:0][ SLOT_COUNT-1:0][     CODE_W-1:0] write_code;
  logic        [      BANKS-1:0]                                   write_needed;

  // Scrub pipeline
  logic                                                            scrub_read_r;
  logic                                                            scrub_check_r;
  logic        [BANK_ADDR_W-1:0]                                   scrub_word_read_r;
  logic        [BANK_ADDR_W-1:0]                                   scrub_word_check_r;
  logic        [    EPOCH_W-1:0]                                   scrub_epoch_read_r;
  logic        [    EPOCH_W-1:0]                                   scrub_epoch_check_r;
  node_entry_t [      BANKS-1:0]                                   scrub_entry_r;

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
        .o_a_rdata(ram_rdata[bank][0]),
        .i_b_en   (ram_en[bank][1]),
        .i_b_we   (ram_we[bank][1]),
        .i_b_addr (ram_addr[bank][1]),
        .i_b_wdata(ram_wdata[bank][1]),
        .i_b_wmask({ENTRY_W{1'b1}}),
        .o_b_rdata(ram_rdata[bank][1])
    );

    amb_geom_anc #(
        .TYPE(TYPE)
    ) u_anc (
        .i_shape       (shape),
        .i_anc         (anc[bank]),
        .i_pos         (pos[bank]),
        .o_anc_valid   (anc_valid[bank]),
        .o_slot_exists (slot_exists[bank]),
        .o_slot_anc    (),
        .o_corner_valid(),
        .o_corner_data (corner_data[bank]),
        .o_corner_bound(corner_bound[bank]),
        .o_bound_exists(bound_exists[bank]),
        .o_bound_canon ()
    );

    assign anc[bank] = {group, BANK_W'(bank)};
  end

  // Code shape
  amb_geom_shape #(
      .TYPE(TYPE)
  ) u_shape (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_distance  (i_distance),
      .o_shape     (shape),
      .o_data_count(),
      .o_row0_mask (),
      .o_col0_mask ()
  );

  // Look the positions up by group in the table of the row width. The width is a register, so
  // only the group select is left behind the group pick.
  always_comb begin
    pos_table = group_pos_of('0);
    for (int unsigned w = 1; w < (1 << GEOM_COL_W); w++) begin
      if (shape.width == GEOM_COL_W'(w)) begin
        pos_table = group_pos_of(GEOM_COL_W'(w));
      end
    end
  end

  assign pos = pos_table[group];

  // Read data with the epoch and pass checks
  // Growth fields written in another pass of the window read as zero, so the second pass starts
  // without a clear.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int p = 0; p < PORTS; p++) begin
        node_entry_t entry;
        entry = ram_rdata[b][p];
        if (entry.epoch != i_epoch) begin
          entry = default_entry(i_epoch);
        end else if (entry.pass != i_pass) begin
          entry.count = '0;
          entry.fused = '0;
        end
        o_acc_rdata[b][p] = entry;
      end
    end
  end

  // Pick the slot table of the distance
  always_comb begin
    anc_slots = '0;
    for (int unsigned k = 0; k < (MAX_DISTANCE - MIN_DISTANCE) / 2 + 1; k++) begin
      if (shape.distance == DIST_W'(MIN_DISTANCE + 2 * k)) begin
        anc_slots = anc_slots_of(MIN_DISTANCE + 2 * k);
      end
    end
  end

  // Find the ancillas with an existing edge of table weight 0. The time-like slots count in
  // every layer, which can only add a node to the zero scan.
  always_comb begin
    for (int a = 0; a < MAX_ANC; a++) begin
      table_zero[a] = (i_weights[a].slot[SLOT_DOWN] == '0) || (i_weights[a].slot[SLOT_UP] == '0);
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        if (anc_slots[a][s] && i_weights[a].slot[s] == '0) begin
          table_zero[a] = 1'b1;
        end
      end
      if (anc_slots[a][SPACE_SLOTS]
          && (i_weights[a].slot[SLOT_BOUND] == '0 || i_weights[a].second == '0)) begin
        table_zero[a] = 1'b1;
      end
      table_zero[a] = table_zero[a] && (ANC_W'(a) < shape.anc_count);
    end
    for (int g = 0; g < GROUPS; g++) begin
      table_zero_group[g] = 1'b0;
      for (int b = 0; b < BANKS; b++) begin
        if (g * BANKS + b < MAX_ANC && table_zero[g*BANKS+b]) begin
          table_zero_group[g] = 1'b1;
        end
      end
    end
  end

  // Time codes of the layer below, none at the bottom of a window
  assign below_code = below_valid_r ? time_code_r : {MAX_ANC{CODE_NORMAL}};

  // Flag a load with any space code, and register the flag with the layer. Taken from the
  // captured codes, this OR tree stood in front of the group pick of the first scan cycle.
  always_comb begin
    load_flagged = 1'b0;
    for (int q = 0; q < MAX_DATA; q++) begin
      if (i_load.space_code[q] != CODE_NORMAL) begin
        load_flagged = 1'b1;
      end
    end
  end

  // Find the groups of four ancillas that can hold a non-default node
  // The layer is taken into registers first and the groups are found from them in the first cycle
  // of its scan. The load port then reaches only the capture registers and the space flag,
  // because the hold repair of the port paths leaves little time for logic behind them.
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      pending_first[g] = space_flagged_r || table_zero_r[g];
      for (int b = 0; b < BANKS; b++) begin
        if (g * BANKS + b < MAX_ANC) begin
          if (events_r[g*BANKS+b] || time_code_r[g*BANKS+b] != CODE_NORMAL
              || down_code_r[g*BANKS+b] != CODE_NORMAL) begin
            pending_first[g] = 1'b1;
          end
        end
      end
    end
  end

  assign pending = layer_first_r ? pending_first : pending_r;

  // Tell whether at most one group is set, in a tree of pairs
  function automatic logic at_most_one(logic [GROUPS-1:0] groups);
    logic [GROUPS-1:0] any;
    logic [GROUPS-1:0] two;
    any = groups;
    two = '0;
    for (int span = 1; span < GROUPS; span = 2 * span) begin
      for (int g = 0; g + span < GROUPS; g = g + 2 * span) begin
        two[g] = two[g] || two[g+span] || (any[g] && any[g+span]);
        any[g] = any[g] || any[g+span];
      end
    end
    return !two[0];
  endfunction

  // Take the next layer while this one has at most one group left, and in its first cycle count
  // its groups directly, because a group pick and a compare of what is left ended past the port's
  // output budget
  assign pending_last = layer_first_r ? at_most_one(pending_first) : pending_last_r;

  // Pick the lowest pending group
  always_comb begin
    group       = '0;
    group_valid = 1'b0;
    for (int g = GROUPS - 1; g >= 0; g--) begin
      if (pending[g]) begin
        group       = GROUP_W'(g);
        group_valid = 1'b1;
      end
    end
    pending_nxt = pending;
    if (group_valid) begin
      pending_nxt[group] = 1'b0;
    end
  end

  assign o_load_ready = !i_clear_valid && !i_scrub_valid && !scrub_read_r && !scrub_check_r
      && (!layer_valid_r || pending_last);
  assign layer_accept = i_load_valid && o_load_ready;
  assign o_load_idle = !layer_valid_r && !write_valid_r;

  // Layer registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      layer_valid_r  <= 1'b0;
      layer_first_r  <= 1'b0;
      below_valid_r  <= 1'b0;
      pending_r      <= '0;
      pending_last_r <= 1'b1;
    end else if (layer_accept) begin
      layer_valid_r <= 1'b1;
      layer_first_r <= 1'b1;
      below_valid_r <= 1'b1;
    end else begin
      layer_first_r  <= 1'b0;
      pending_r      <= pending_nxt;
      pending_last_r <= at_most_one(pending_nxt);
      if (pending_nxt == '0) begin
        layer_valid_r <= 1'b0;
      end
    end
  end

  // Capture the layer. The DOWN weight of a layer is the time weight of the layer below.
  always_ff @(posedge i_clk) begin
    if (layer_accept) begin
      layer_r         <= i_load.layer;
      events_r        <= i_load.events;
      time_code_r     <= i_load.time_code;
      down_code_r     <= below_code;
      space_code_r    <= i_load.space_code;
      space_flagged_r <= load_flagged;
      table_zero_r    <= table_zero_group;
    end
  end

  // Copy the zero weights every cycle. The table changes only while no layer is loaded, so the
  // copy is never behind when a layer is scanned, and the write stage no longer reaches the
  // weight ports, whose hold repair had landed on its paths.
  always_ff @(posedge i_clk) begin
    for (int a = 0; a < MAX_ANC; a++) begin
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        space_zero_r[a][s] <= (i_weights[a].slot[s] == '0);
      end
      bound_zero_r[a] <= (i_weights[a].slot[SLOT_BOUND] == '0) || (i_weights[a].second == '0);
      time_zero_r[a]  <= (i_weights[a].slot[SLOT_DOWN] == '0) || (i_weights[a].slot[SLOT_UP] == '0);
    end
  end

  // Pad the space weights to every value a corner index can take
  assign space_code = {{(DATA_SLOTS - MAX_DATA) {CODE_NORMAL}}, space_code_r};

  // Slot codes of the four ancillas of the group. The boundary slot keeps the canonical (lowest)
  // boundary qubit's code and the other one's in code2.
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic [      ANC_W-1:0]             a;
      logic [     CODE_W-1:0]             bound_code;
      logic [     CODE_W-1:0]             bound_code2;
      logic [SPACE_SLOTS-1:0][CODE_W-1:0] corner_code;
      logic [SPACE_SLOTS-1:0]             space_zero;
      logic                               bound_zero;
      logic                               time_zero;
      a = anc[b];
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        corner_code[s]   = space_code[corner_data[b][s]];
        write_code[b][s] = slot_exists[b][s] ? corner_code[s] : CODE_NORMAL;
      end

      bound_code  = CODE_NORMAL;
      bound_code2 = CODE_NORMAL;
      for (int s = SPACE_SLOTS - 1; s >= 0; s--) begin
        if (corner_bound[b][s]) begin
          bound_code = corner_code[s];
        end
      end
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        if (corner_bound[b][s]) begin
          bound_code2 = corner_code[s];
        end
      end
      write_code[b][SLOT_BOUND] = bound_code;
      write_code2[b] = bound_code2;
      write_code[b][SLOT_DOWN] = (int'(a) < MAX_ANC) ? down_code_r[a] : CODE_NORMAL;
      write_code[b][SLOT_UP] = (int'(a) < MAX_ANC) ? time_code_r[a] : CODE_NORMAL;

      // Check for a weight of 0 after the flags and the table. An ancilla past the table has
      // weights of 0.
      space_zero = (int'(a) < MAX_ANC) ? space_zero_r[a] : '1;
      bound_zero = (int'(a) < MAX_ANC) ? bound_zero_r[a] : 1'b1;
      time_zero = (int'(a) < MAX_ANC) ? time_zero_r[a] : 1'b1;
      write_zero[b] = (write_code[b][SLOT_DOWN] == CODE_ERASED)
          || (write_code[b][SLOT_UP] == CODE_ERASED) || time_zero;
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        if (slot_exists[b][s] && (corner_code[s] == CODE_ERASED || space_zero[s])) begin
          write_zero[b] = 1'b1;
        end
      end
      if (bound_exists[b] && (bound_code == CODE_ERASED || bound_code2 == CODE_ERASED
          || bound_zero)) begin
        write_zero[b] = 1'b1;
      end

      write_needed[b] = anc_valid[b] && (((int'(a) < MAX_ANC) && events_r[a])
          || write_code[b] != {SLOT_COUNT{CODE_NORMAL}} || write_code2[b] != CODE_NORMAL
          || write_zero[b]);
    end
  end

  // Write stage registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      write_valid_r <= 1'b0;
    end else begin
      write_valid_r <= layer_valid_r && group_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    write_layer_r <= layer_r;
    for (int b = 0; b < BANKS; b++) begin
      write_anc_valid_r[b] <= write_needed[b];
      write_anc_r[b]       <= anc[b];
      write_defect_r[b]    <= (int'(anc[b]) < MAX_ANC) && events_r[anc[b]];
      write_code_r[b]      <= write_code[b];
      write_code2_r[b]     <= write_code2[b];
      write_zero_r[b]      <= write_zero[b];
    end
  end

  // Drive the banks
  always_comb begin
    node_entry_t entry;
    entry     = default_entry(i_epoch);
    ram_en    = '0;
    ram_we    = '0;
    ram_addr  = '0;
    ram_wdata = '0;
    if (i_clear_valid) begin
      for (int b = 0; b < BANKS; b++) begin
        ram_en[b]       = '1;
        ram_we[b]       = '1;
        ram_addr[b][0]  = i_clear_word;
        ram_addr[b][1]  = i_clear_word + BANK_ADDR_W'(BANK_WORDS / 2);
        ram_wdata[b][0] = default_entry(i_epoch);
        ram_wdata[b][1] = default_entry(i_epoch);
      end
    end else if (i_scrub_valid || scrub_check_r) begin
      for (int b = 0; b < BANKS; b++) begin
        if (i_scrub_valid) begin
          ram_en[b][1]   = 1'b1;
          ram_addr[b][1] = i_scrub_word;
        end
        if (scrub_check_r && (scrub_entry_r[b].epoch != i_epoch || scrub_epoch_check_r != i_epoch)) begin
          ram_en[b][0]    = 1'b1;
          ram_we[b][0]    = 1'b1;
          ram_addr[b][0]  = scrub_word_check_r;
          ram_wdata[b][0] = default_entry(i_epoch);
        end
      end
    end else if (write_valid_r) begin
      for (int b = 0; b < BANKS; b++) begin
        entry           = default_entry(i_epoch);
        entry.defect    = write_defect_r[b];
        entry.code      = write_code_r[b];
        entry.code2     = write_code2_r[b];
        ram_en[b][0]    = write_anc_valid_r[b];
        ram_we[b][0]    = 1'b1;
        ram_addr[b][0]  = {write_layer_r, write_anc_r[b][ANC_W-1:BANK_W]};
        ram_wdata[b][0] = entry;
      end
    end else begin
      ram_en    = i_acc_en;
      ram_we    = i_acc_we;
      ram_addr  = i_acc_word;
      ram_wdata = i_acc_wdata;
    end
  end

  // Report the written nodes
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      o_node_valid[b]  = write_valid_r && write_anc_valid_r[b];
      o_node_addr[b]   = {write_layer_r, write_anc_r[b]};
      o_node_defect[b] = write_defect_r[b];
      o_node_zero[b]   = write_zero_r[b];
    end
  end

  // Scrub pipeline: read, capture, rewrite if stale
  // A word scrubbed for an earlier window is rewritten whatever its tag, because a tag equal to
  // the current one can then only be left from 2^EPOCH_W windows before.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scrub_read_r  <= 1'b0;
      scrub_check_r <= 1'b0;
    end else begin
      scrub_read_r  <= i_scrub_valid;
      scrub_check_r <= scrub_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    scrub_word_read_r   <= i_scrub_word;
    scrub_word_check_r  <= scrub_word_read_r;
    scrub_epoch_read_r  <= i_scrub_epoch;
    scrub_epoch_check_r <= scrub_epoch_read_r;
    if (scrub_read_r) begin
      for (int b = 0; b < BANKS; b++) begin
        scrub_entry_r[b] <= ram_rdata[b][1];
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  a_access_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (|i_acc_en) |-> !(i_clear_valid || i_scrub_valid || scrub_check_r || write_valid_r))
  else $error("graph store access while loading or scrubbing");

  // The groups found from the captured layer are those that the load names
  logic [GROUPS-1:0] pending_load;
  always_comb begin
    logic any_space;
    any_space = 1'b0;
    for (int q = 0; q < MAX_DATA; q++) begin
      any_space = any_space || i_load.space_code[q] != CODE_NORMAL;
    end
    for (int g = 0; g < GROUPS; g++) begin
      pending_load[g] = any_space || table_zero_group[g];
      for (int b = 0; b < BANKS; b++) begin
        if (g * BANKS + b < MAX_ANC && (i_load.events[g*BANKS+b]
            || i_load.time_code[g*BANKS+b] != CODE_NORMAL || below_code[g*BANKS+b] != CODE_NORMAL))
        begin
          pending_load[g] = 1'b1;
        end
      end
    end
  end

  a_pending_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
      layer_valid_r |-> pending_last == (pending_nxt == '0))
  else $error("graph store miscounted the groups left in its layer");

  a_pending_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_accept && !i_flush |=> layer_first_r && pending_first == $past(
      pending_load
  ))
  else $error("graph store groups of the captured layer differ from those of the load");

  a_first_in_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) layer_first_r |-> layer_valid_r)
  else $error("graph store first scan cycle outside a layer");

  a_load_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_valid |-> !$isunknown(i_load))
  else $error("graph store load with unknown fields");

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_assert_slots
    a_slot_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        layer_valid_r && group_valid && anc_valid[bank] && int'(anc[bank]) < MAX_ANC
        |-> anc_slots[anc[bank]] == {bound_exists[bank], slot_exists[bank]})
    else $error("graph store slot table differs from the geometry at ancilla %0d", anc[bank]);
  end

  // The space flag and the zero weights match the captured layer and the live table
  logic                                space_captured;
  logic [MAX_ANC-1:0][SPACE_SLOTS-1:0] space_zero_live;
  logic [MAX_ANC-1:0]                  bound_zero_live;
  logic [MAX_ANC-1:0]                  time_zero_live;
  always_comb begin
    space_captured = 1'b0;
    for (int q = 0; q < MAX_DATA; q++) begin
      space_captured = space_captured || space_code_r[q] != CODE_NORMAL;
    end
    for (int a = 0; a < MAX_ANC; a++) begin
      for (int s = 0; s < SPACE_SLOTS; s++) begin
        space_zero_live[a][s] = i_weights[a].slot[s] == '0;
      end
      bound_zero_live[a] = i_weights[a].slot[SLOT_BOUND] == '0 || i_weights[a].second == '0;
      time_zero_live[a]  = i_weights[a].slot[SLOT_DOWN] == '0 || i_weights[a].slot[SLOT_UP] == '0;
    end
  end

  a_space_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_first_r |-> space_flagged_r == space_captured)
  else $error("graph store space flag differs from the captured layer");

  a_zero_copy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      layer_valid_r && group_valid |-> {space_zero_r, bound_zero_r, time_zero_r}
      == {space_zero_live, bound_zero_live, time_zero_live})
  else $error("graph store zero weights changed while a layer was scanned");

  // The table gives each bank the row and column of its ancilla
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_assert_pos
    a_pos_table :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        layer_valid_r && group_valid && shape.width != '0
        |-> pos[bank].row == GEOM_ROW_W'(int'(anc[bank]) / int'(shape.width))
        && pos[bank].column == GEOM_COL_W'(int'(anc[bank]) % int'(shape.width)))
    else $error("graph store position table is wrong at ancilla %0d", anc[bank]);
  end

  a_layer_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load_valid |-> i_load.layer < LAYER_W'(MAX_LAYERS))
  else $error("graph store load of layer %0d", i_load.layer);
`endif

endmodule
