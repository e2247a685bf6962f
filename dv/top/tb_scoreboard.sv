// Trace scoreboard and syndrome check

module tb_scoreboard
  import tb_pkg::*;
#(
    parameter string NAME = "scoreboard"
) (
    input logic          clk,
    input longint        cycle,
    input logic          trace_x_valid,
    input logic   [ 1:0] trace_x_kind,
    input logic   [31:0] trace_x_round,
    input logic   [ 6:0] trace_x_index,
    input logic   [ 3:0] trace_x_gen,
    input logic   [ 1:0] trace_x_marks,
    input logic          trace_z_valid,
    input logic   [ 1:0] trace_z_kind,
    input logic   [31:0] trace_z_round,
    input logic   [ 6:0] trace_z_index,
    input logic   [ 3:0] trace_z_gen,
    input logic   [ 1:0] trace_z_marks
);

  localparam int MAX_DATA = 121;

  // Code geometry: the stabilizers of each type that hold a data qubit
  int                distance = 3;
  int                data_count = 9;
  int                ancilla_count = 4;
  int                holder_count           [2] [   MAX_DATA];
  int                holder                 [2] [   MAX_DATA] [2];

  // Experiment shape
  int                init_type = 1;
  int                measured_type = 1;
  longint            final_round = -1;

  // Expected windows per type, entries stored flat
  int                expect_first           [2] [          $];
  int                expect_count           [2] [          $];
  int                expect_offset          [2] [          $];
  int                expect_size            [2] [          $];
  trace_key_t        expect_entry           [2] [          $];
  logic       [63:0] events                 [2] [longint];

  // Observed state
  logic              running = 1'b0;
  longint            abort_cycle = -1;
  logic              armed = 1'b0;
  bit                current                [2] [trace_key_t];
  trace_key_t        current_order          [2] [          $];
  logic       [63:0] flips                  [2] [longint];
  longint            next_first             [2];
  int                windows_seen           [2];
  int                windows_matched        [2];
  int                windows_syndrome_ok    [2];
  longint            marker_cycle           [2] [          $];
  int                marker_first           [2] [          $];
  int                marker_count           [2] [          $];
  logic              final_seen             [2];
  longint            entries_seen = 0;
  longint            window_start           [2] [          $];
  logic              window_open            [2];
  int                marker_gen             [2] [          $];

  // With the copy point decided at run time, the windows and their generations
  // are left to the post-simulation checker
  logic              compare_entries = 1'b1;

  // APPLY writes of an unchanged table leave the decode alone, but their copy point is decided
  // at run time, so only the steps of the marker generation are checked
  logic              check_gen = 1'b1;
  int                expect_gen             [2] [          $];
  int                expect_marks           [2] [          $];
  int                dump_fd = 0;

  initial begin
    for (int t = 0; t < 2; t++) begin
      next_first[t]          = 0;
      windows_seen[t]        = 0;
      windows_matched[t]     = 0;
      windows_syndrome_ok[t] = 0;
      final_seen[t]          = 1'b0;
      window_open[t]         = 1'b0;
      for (int q = 0; q < MAX_DATA; q++) begin
        holder_count[t][q] = 0;
        holder[t][q]       = '{0, 0};
      end
    end
  end

  // Geometry: type, ancilla, qubit count, qubits
  task automatic load_geometry(string path, int d);
    int fd;
    int code;
    int t;
    int a;
    int n;
    int q;
    distance      = d;
    data_count    = d * d;
    ancilla_count = (d * d - 1) / 2;
    for (int k = 0; k < 2; k++) begin
      for (int j = 0; j < MAX_DATA; j++) holder_count[k][j] = 0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%d %d %d", t, a, n);
      if (code != 3) break;
      for (int k = 0; k < n; k++) begin
        code = $fscanf(fd, "%d", q);
        if (code != 1 || q >= MAX_DATA || holder_count[t][q] >= 2) begin
          error(NAME, $sformatf("%s: bad support of type %0d ancilla %0d", path, t, a));
          break;
        end
        holder[t][q][holder_count[t][q]] = a;
        holder_count[t][q]++;
      end
    end
    $fclose(fd);
  endtask

  // Detection events: type, round, ancilla mask in hex
  task automatic load_events(string path);
    int            fd;
    int            code;
    int            t;
    longint        round;
    logic   [63:0] mask;
    events[0].delete();
    events[1].delete();
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%d %d %h", t, round, mask);
      if (code != 3) break;
      events[t][round] = mask;
    end
    $fclose(fd);
  endtask

  // Expected windows: W type first count entries generation marks, then C kind round index per
  // entry
  task automatic load_trace(string path);
    int     fd;
    int     code;
    string  tag;
    int     t;
    int     first;
    int     count;
    int     size;
    int     generation;
    int     marks;
    int     kind;
    longint round;
    int     index;
    for (int k = 0; k < 2; k++) begin
      expect_first[k].delete();
      expect_count[k].delete();
      expect_offset[k].delete();
      expect_size[k].delete();
      expect_entry[k].delete();
      expect_gen[k].delete();
      expect_marks[k].delete();
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error(NAME, $sformatf("cannot open %s", path));
      return;
    end
    forever begin
      code = $fscanf(fd, "%s %d %d %d %d %d %d", tag, t, first, count, size, generation, marks);
      if (code != 7 || tag != "W") break;
      expect_first[t].push_back(first);
      expect_gen[t].push_back(generation);
      expect_marks[t].push_back(marks);
      expect_count[t].push_back(count);
      expect_offset[t].push_back(expect_entry[t].size());
      expect_size[t].push_back(size);
      for (int k = 0; k < size; k++) begin
        code = $fscanf(fd, "%s %d %d %d", tag, kind, round, index);
        if (code != 4 || tag != "C") begin
          error(NAME, $sformatf("%s: window at round %0d is short", path, first));
          break;
        end
        expect_entry[t].push_back(trace_key(kind[1:0], round[31:0], index[6:0]));
      end
    end
    $fclose(fd);
  endtask

  task automatic start(int init_basis, int final_basis, longint final_at);
    init_type     = (init_basis == 0) ? 1 : 0;
    measured_type = (final_basis == 0) ? 1 : 0;
    final_round   = final_at;
    for (int t = 0; t < 2; t++) begin
      current[t].delete();
      current_order[t].delete();
      flips[t].delete();
      marker_cycle[t].delete();
      marker_first[t].delete();
      marker_count[t].delete();
      next_first[t]          = 0;
      windows_seen[t]        = 0;
      windows_matched[t]     = 0;
      windows_syndrome_ok[t] = 0;
      final_seen[t]          = 1'b0;
      window_start[t].delete();
      window_open[t] = 1'b0;
      marker_gen[t].delete();
    end
    entries_seen = 0;
    running      = 1'b1;
  endtask

  // Stop comparing, as after a core reset; later entries are errors
  task automatic abort();
    running     = 1'b0;
    abort_cycle = cycle;
  endtask

  // Entries of the open window, taken but not yet closed by a marker
  function automatic int open_entries(int t);
    return current[t].size();
  endfunction

  function automatic int expected_windows(int t);
    return expect_first[t].size();
  endfunction

  // Nodes of one layer that hold detectors
  function automatic logic [63:0] layer_nodes(int t, longint round);
    logic [63:0] all;
    all = (64'd1 << ancilla_count) - 64'd1;
    if (round < 0) return '0;
    if (round == 0 && t != init_type) return '0;
    if (final_round >= 0 && round > final_round) return '0;
    if (final_round >= 0 && round == final_round && t != measured_type) return '0;
    return all;
  endfunction

  function automatic string mask_list(logic [63:0] mask);
    string text;
    text = "";
    for (int a = 0; a < 64; a++) begin
      if (mask[a]) text = {text, $sformatf(" %0d", a)};
    end
    return text;
  endfunction

  task automatic flip(int t, longint round, int ancilla);
    if (!flips[t].exists(round)) flips[t][round] = '0;
    flips[t][round][ancilla] = ~flips[t][round][ancilla];
  endtask

  // Compare a window's entries with the model as sets
  task automatic compare_window(int t, int w, int first, int count);
    bit expected[trace_key_t];
    bit seen    [trace_key_t];
    int missing;
    int extra;
    if (w >= expect_first[t].size()) begin
      error(NAME, $sformatf(
            "type %0d: window %0d at round %0d beyond the %0d expected",
            t,
            w,
            first,
            expect_first[t].size()
            ));
      return;
    end
    if (first != expect_first[t][w] || count != expect_count[t][w]) begin
      error(NAME, $sformatf(
            "type %0d window %0d: marker round %0d count %0d, expected %0d count %0d",
            t,
            w,
            first,
            count,
            expect_first[t][w],
            expect_count[t][w]
            ));
    end
    if (!compare_entries) begin
      if (first == expect_first[t][w] && count == expect_count[t][w]) windows_matched[t]++;
      return;
    end
    for (int k = 0; k < expect_size[t][w]; k++) begin
      expected[expect_entry[t][expect_offset[t][w]+k]] = 1'b1;
    end
    missing = 0;
    extra   = 0;
    foreach (expected[key]) begin
      if (!current[t].exists(key)) begin
        missing++;
        if (missing <= 8) begin
          error(NAME, $sformatf("type %0d window %0d: missing %s", t, w, key_text(key)));
        end
      end
    end
    seen = current[t];
    foreach (seen[key]) begin
      if (!expected.exists(key)) begin
        extra++;
        if (extra <= 8) begin
          error(NAME, $sformatf("type %0d window %0d: unexpected %s", t, w, key_text(key)));
        end
      end
    end
    if (missing == 0 && extra == 0 && first == expect_first[t][w] && count == expect_count[t][w]) begin
      windows_matched[t]++;
    end else begin
      error(NAME, $sformatf(
            "type %0d window %0d (rounds %0d to %0d): %0d missing, %0d unexpected",
            t,
            w,
            first,
            first + count - 1,
            missing,
            extra
            ));
    end
  endtask

  // Recompute every committed node from the corrections on the trace
  task automatic check_syndrome(int t, int w, longint first, int count);
    int wrong;
    wrong = 0;
    for (longint r = first; r < first + count; r++) begin
      logic [63:0] nodes;
      logic [63:0] got;
      logic [63:0] want;
      nodes = layer_nodes(t, r);
      got   = flips[t].exists(r) ? flips[t][r] : '0;
      want  = events[t].exists(r) ? events[t][r] : '0;
      if (((got ^ want) & nodes) != '0) begin
        wrong++;
        if (wrong <= 4) begin
          error(NAME, $sformatf(
                "type %0d window %0d round %0d: corrections flip%s, events%s",
                t,
                w,
                r,
                mask_list(
                    got & nodes
                ),
                mask_list(
                    want & nodes
                )
                ));
        end
      end
      if ((want & ~nodes) != '0) begin
        error(NAME, $sformatf(
              "type %0d round %0d: events on absent nodes%s", t, r, mask_list(want & ~nodes)));
      end
      flips[t].delete(r);
    end
    if (wrong == 0) windows_syndrome_ok[t]++;
  endtask

  task automatic take(int t, logic [1:0] kind, logic [31:0] round, logic [6:0] index,
                      logic [3:0] generation, logic [1:0] marks);
    trace_key_t key;
    key = trace_key(kind, round, index);
    // The abort at the reset's first edge may run ahead of the trace monitor in the same time
    // step, and an entry that this edge takes belongs to the experiment that the reset cuts
    if (!running && abort_cycle >= 0 && cycle <= abort_cycle + 1) return;
    if (!running) begin
      error(NAME, $sformatf(
            "cycle %0d: type %0d trace entry %s outside an experiment", cycle, t, key_text(key)));
      return;
    end
    entries_seen++;
    if (dump_fd != 0) begin
      $fdisplay(dump_fd, "E %0d %0d %0d %0d %0d %0d %0d", t, kind, round, index, generation, cycle,
                marks);
    end

    // Corrections carry generation 0 and no mark bits
    if (kind != KIND_MARKER && generation !== 4'd0) begin
      error(NAME, $sformatf("type %0d: %s carries generation %0d", t, key_text(key), generation));
    end
    if (kind != KIND_MARKER && marks !== 2'd0) begin
      error(NAME, $sformatf("type %0d: %s carries mark bits %b", t, key_text(key), marks));
    end

    // Note the cycle of each window's first entry, or of its marker if it has none
    if (!window_open[t]) begin
      window_start[t].push_back(cycle);
      window_open[t] = 1'b1;
    end
    case (kind)
      KIND_SPACE: begin
        if (index >= data_count) begin
          error(NAME, $sformatf("type %0d: %s names no data qubit", t, key_text(key)));
        end else begin
          if (layer_nodes(t, round) == '0) begin
            error(NAME, $sformatf("type %0d: %s lies in a layer without nodes", t, key_text(key)));
          end
          for (int k = 0; k < holder_count[t][index]; k++) flip(t, round, holder[t][index][k]);
        end
      end
      KIND_TIME: begin
        if (index >= ancilla_count) begin
          error(NAME, $sformatf("type %0d: %s names no ancilla", t, key_text(key)));
        end else begin
          if (layer_nodes(t, round) == '0 && layer_nodes(t, longint'(round) + 1) == '0) begin
            error(NAME, $sformatf("type %0d: %s joins no nodes", t, key_text(key)));
          end
          flip(t, round, index);
          flip(t, longint'(round) + 1, index);
        end
      end
      KIND_MARKER: begin
        int w;
        w = windows_seen[t];

        // Check round contiguity
        if (round != next_first[t]) begin
          error(NAME, $sformatf(
                "type %0d window %0d: first round %0d, expected %0d", t, w, round, next_first[t]));
        end
        if (final_round >= 0 && longint'(round) + index - 1 > final_round) begin
          error(NAME, $sformatf(
                "type %0d window %0d: rounds %0d to %0d pass the FINAL round %0d",
                t,
                w,
                round,
                round + index - 1,
                final_round
                ));
        end
        if (final_round >= 0 && longint'(round) + index - 1 == final_round) begin
          final_seen[t] = 1'b1;
        end else if (index != distance) begin
          error(NAME, $sformatf(
                "type %0d window %0d: %0d rounds committed by a normal window", t, w, index));
        end
        next_first[t] = longint'(round) + index;

        // Check the table generation of the window
        if (compare_entries && check_gen && w < expect_gen[t].size()
            && generation !== 4'(expect_gen[t][w])) begin
          error(NAME, $sformatf(
                "type %0d window %0d: marker generation %0d, expected %0d",
                t,
                w,
                generation,
                expect_gen[t][w]
                ));
        end
        // Check the mark bits {OVERFLOW, APPLIED} of the window's list
        if (compare_entries && w < expect_marks[t].size() && marks !== 2'(expect_marks[t][w])) begin
          error(NAME, $sformatf(
                "type %0d window %0d: marker mark bits %b, expected %b",
                t,
                w,
                marks,
                2'(expect_marks[t][w])
                ));
        end
        if (w > 0 && generation !== 4'(marker_gen[t][w-1])
            && generation !== 4'(marker_gen[t][w-1] + 1)) begin
          error(NAME, $sformatf(
                "type %0d window %0d: generation went from %0d to %0d",
                t,
                w,
                marker_gen[t][w-1],
                generation
                ));
        end

        // Pair the X and Z markers
        marker_cycle[t].push_back(cycle);
        marker_first[t].push_back(round);
        marker_count[t].push_back(index);
        marker_gen[t].push_back(int'(generation));
        if (marker_first[1-t].size() > w) begin
          if (marker_first[1-t][w] != round || marker_count[1-t][w] != index) begin
            error(NAME, $sformatf("window %0d: X and Z markers differ", w));
          end
          if (marker_gen[1-t][w] != int'(generation)) begin
            error(NAME, $sformatf(
                  "window %0d: X marker generation %0d, Z marker generation %0d",
                  w,
                  marker_gen[0][w],
                  marker_gen[1][w]
                  ));
          end
        end

        compare_window(t, w, round, index);
        check_syndrome(t, w, round, index);
        current[t].delete();
        current_order[t].delete();
        windows_seen[t]++;
        window_open[t] = 1'b0;
        return;
      end
      default: begin
        error(NAME, $sformatf("type %0d: trace kind 3 at round %0d", t, round));
      end
    endcase
    if (current[t].exists(key)) begin
      error(NAME, $sformatf("type %0d: %s repeated in one window", t, key_text(key)));
    end
    current[t][key] = 1'b1;
    current_order[t].push_back(key);
  endtask

  // Outputs count only once the first reset has reached them
  always @(posedge clk) begin
    if (armed && trace_x_valid === 1'b1) begin
      take(0, trace_x_kind, trace_x_round, trace_x_index, trace_x_gen, trace_x_marks);
    end
    if (armed && trace_z_valid === 1'b1) begin
      take(1, trace_z_kind, trace_z_round, trace_z_index, trace_z_gen, trace_z_marks);
    end
  end

endmodule
