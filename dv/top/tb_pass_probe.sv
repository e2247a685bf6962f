// Pass and mark cycles of correlated windows

// The probe reads the window manager's launch, commit and load handshakes and each decoder's
// pass ends through hierarchical references, so it only reports. The simulator compiles it into
// the correlated rate and burst tests alone, because a synthesized netlist has none of these
// names. The coverage build of tb_top holds it for every test, so it stays idle unless the test
// gives +pass_probe.
module tb_pass_probe
  import amb_pkg::*;
  import tb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        run,
    input logic        open,
    input logic        launch,
    input logic        correlate,
    input logic        load_fire_x,
    input logic        load_fire_z,
    input logic        first_done_x,
    input logic        first_done_z,
    input logic        done_x,
    input logic        done_z,
    input logic [15:0] mark_cycles_x,
    input logic [15:0] mark_cycles_z,
    input logic        commit
);

  // Count as the environment does, which reads its cycle before the edge's own increment
  longint cycle = -1;
  longint open_cycle = -1;
  longint last_load_cycle = -1;
  longint launch_cycle = -1;
  longint first_cycle              [2];
  longint done_cycle               [2];
  longint marks                    [2];
  longint commit_cycle = -1;
  logic   window_correlated = 1'b0;

  longint pass1                    [2] [$];
  longint gap                      [2] [$];
  longint pass2                    [2] [$];
  longint idle                     [2] [$];
  longint load                     [$];
  int     windows_seen = 0;
  int     timeline_fd = 0;
  string  timeline_path;
  bit     enabled = 1'b0;

  initial begin
    enabled = $test$plusargs("pass_probe");
    if (enabled && $value$plusargs("pass_timeline=%s", timeline_path)) begin
      timeline_fd = $fopen(timeline_path, "w");
      if (timeline_fd == 0) error("pass_probe", $sformatf("cannot write %s", timeline_path));
    end
  end

  function automatic void forget_window();
    launch_cycle = -1;
    foreach (first_cycle[t]) begin
      first_cycle[t] = -1;
      done_cycle[t]  = -1;
      marks[t]       = -1;
    end
  endfunction

  // Follow each window from its open to its commit
  always @(posedge clk) begin
    cycle++;
    if (enabled) follow_window();
  end

  function automatic void follow_window();
    if (rst_n !== 1'b1 || run !== 1'b1) begin
      forget_window();
      open_cycle = -1;
    end else begin
      // The commit pulse comes with the next window's open
      if (commit === 1'b1 && launch_cycle >= 0) begin
        commit_cycle = cycle;
        record_window();
      end
      if (open === 1'b1) begin
        forget_window();
        open_cycle      = cycle;
        last_load_cycle = -1;
      end
      if (load_fire_x === 1'b1 || load_fire_z === 1'b1) last_load_cycle = cycle;
      if (launch === 1'b1) begin
        launch_cycle      = cycle;
        window_correlated = 1'b0;
      end
      if (launch_cycle >= 0 && correlate === 1'b1) window_correlated = 1'b1;
      if (first_done_x === 1'b1) first_cycle[0] = cycle;
      if (first_done_z === 1'b1) first_cycle[1] = cycle;
      if (done_x === 1'b1) begin
        done_cycle[0] = cycle;
        marks[0]      = mark_cycles_x;
      end
      if (done_z === 1'b1) begin
        done_cycle[1] = cycle;
        marks[1]      = mark_cycles_z;
      end
    end
  endfunction

  // Count a window whose types both ran two passes, as a type without a graph runs none
  function automatic void record_window();
    logic both;
    both = window_correlated;
    foreach (first_cycle[t]) begin
      if (first_cycle[t] < 0 || done_cycle[t] < 0 || marks[t] < 0) both = 1'b0;
    end
    if (both) begin
      windows_seen++;
      foreach (first_cycle[t]) begin
        pass1[t].push_back(first_cycle[t] - launch_cycle);
        gap[t].push_back(marks[t]);
        pass2[t].push_back(done_cycle[t] - first_cycle[t] - marks[t]);
        idle[t].push_back(commit_cycle - done_cycle[t]);
      end
      if (open_cycle >= 0) load.push_back(launch_cycle - open_cycle);
    end
    if (timeline_fd != 0) begin
      $fdisplay(timeline_fd, "W %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", open_cycle,
                last_load_cycle, launch_cycle, first_cycle[0], first_cycle[1], marks[0], marks[1],
                done_cycle[0], done_cycle[1], commit_cycle, both);
    end
  endfunction

  function automatic void figure(string what, int t, longint values[$]);
    longint sorted[$];
    longint sum;
    string  type_field;
    sorted = values;
    sorted.sort();
    sum = 0;
    foreach (sorted[k]) sum += sorted[k];
    type_field = (t < 0) ? "" : $sformatf(" type=%s", t == 0 ? "x" : "z");
    $display("FIGURE %s%s mean=%0.1f p99=%0d max=%0d windows=%0d", what, type_field,
             real'(sum) / sorted.size(), sorted[(sorted.size()*99+99)/100-1], sorted[$],
             sorted.size());
  endfunction

  // Report once the simulation ends
  final begin
    if (timeline_fd != 0) $fclose(timeline_fd);
    if (enabled) report_passes();
  end

  // Fail when no correlated window was timed
  function automatic void report_passes();
    if (windows_seen == 0) begin
      $display("ERROR pass_probe: no window ran two passes in both types, so no pass was timed");
    end else begin
      $display("[pass_probe] %0d windows timed in both passes", windows_seen);
      for (int t = 0; t < 2; t++) begin
        figure("pass1", t, pass1[t]);
        figure("marks", t, gap[t]);
        figure("pass2", t, pass2[t]);
        figure("idle", t, idle[t]);
      end
      if (load.size() > 0) figure("load", -1, load);
    end
  endfunction

endmodule

bind amb_qec tb_pass_probe pass_probe (
    .clk          (i_clk),
    .rst_n        (i_rst_n),
    .run          (run),
    .open         (window_open),
    .launch       (launch),
    .correlate    (window_correlate),
    .load_fire_x  (load_valid_x && load_ready_x),
    .load_fire_z  (load_valid_z && load_ready_z),
    .first_done_x (first_done_x),
    .first_done_z (first_done_z),
    .done_x       (decode_done_x),
    .done_z       (decode_done_z),
    .mark_cycles_x(u_decoder_x.o_mark_cycles),
    .mark_cycles_z(u_decoder_z.o_mark_cycles),
    .commit       (window_commit)
);
