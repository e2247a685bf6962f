// Pass phases of correlated windows

package tb_phase_pkg;

  localparam int MAX_PROBES = 8;

  // Phases of a decoder, as the pass probe follows them
  localparam int PHASE_OUTSIDE = 0;
  localparam int PHASE_FIRST = 1;
  localparam int PHASE_MARKS = 2;
  localparam int PHASE_SECOND = 3;
  localparam int PHASES = 4;

  // Events that cut a window
  localparam int EVENT_RESET = 0;
  localparam int EVENT_DROP = 1;
  localparam int EVENTS = 2;

  localparam string PHASE_NAME[PHASES] = '{"outside", "pass 1", "between", "pass 2"};
  localparam string EVENT_NAME[EVENTS] = '{"core reset", "run dropped"};

  // State that every bound probe shares with the environment
  int probes = 0;
  string probe_name[MAX_PROBES];
  int current_phase[MAX_PROBES];
  int current_since[MAX_PROBES];
  int launches[MAX_PROBES];
  int completed[MAX_PROBES];
  int hits[MAX_PROBES][EVENTS][PHASES];

  function automatic void record(int slot, int event_kind, int phase, int since);
    hits[slot][event_kind][phase]++;
    if (phase != PHASE_OUTSIDE) begin
      $display("phase: %s: %s in %s, %0d cycles into it", probe_name[slot], EVENT_NAME[event_kind],
               PHASE_NAME[phase], since);
    end
  endfunction

  // Print the events per phase, and fail unless every phase in +phase_require_reset or
  // +phase_require_drop (digits 1 to 3) was cut by that event in some decoder
  function automatic void report();
    string required[EVENTS];
    string line;
    int    total;
    logic  asked;
    asked = $value$plusargs("phase_require_reset=%s", required[EVENT_RESET]);
    asked = $value$plusargs("phase_require_drop=%s", required[EVENT_DROP]) || asked;
    if (probes == 0) begin
      if (asked) tb_pkg::error("phase", "pass phases are required, but no decoder has a probe");
      return;
    end
    for (int slot = 0; slot < probes; slot++) begin
      line = $sformatf(
          "phase: %s: %0d correlated launches, %0d completed",
          probe_name[slot],
          launches[slot],
          completed[slot]
      );
      for (int e = 0; e < EVENTS; e++) begin
        line = {line, $sformatf(", %s", EVENT_NAME[e])};
        for (int p = 0; p < PHASES; p++) begin
          line = {line, $sformatf(" %s %0d", PHASE_NAME[p], hits[slot][e][p])};
        end
      end
      $display("%s", line);
    end
    for (int e = 0; e < EVENTS; e++) begin
      for (int k = 0; k < required[e].len(); k++) begin
        int phase;
        phase = required[e][k] - "0";
        if (phase < PHASE_FIRST || phase > PHASE_SECOND) begin
          tb_pkg::error("phase", $sformatf("unknown phase %s in the requirement", required[e][k]));
          continue;
        end
        total = 0;
        for (int slot = 0; slot < probes; slot++) total += hits[slot][e][phase];
        if (total == 0) begin
          tb_pkg::error("phase", $sformatf(
                        "no %s fell %s of a correlated window",
                        EVENT_NAME[e],
                        phase == PHASE_MARKS ? "between the passes" : {"in ", PHASE_NAME[phase]}
                        ));
        end else begin
          $display("phase: %0d times %s %s", total, EVENT_NAME[e], PHASE_NAME[phase]);
        end
      end
    end
  endfunction

endpackage
