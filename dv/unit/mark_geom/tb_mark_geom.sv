// Mark node table testbench

module tb_mark_geom;
  import amb_pkg::*;

  localparam int unsigned TYPES = 2;
  localparam int unsigned DATA_SLOTS = 1 << DATA_W;

  logic       [DIST_W-1:0] distance;
  logic       [DATA_W-1:0] qubit;
  mark_geom_t              geom       [TYPES];
  int                      errors = 0;
  int                      checks = 0;

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    amb_mark_geom #(
        .TYPE(stab_type_e'(t))
    ) u_geom (
        .i_distance(distance),
        .i_qubit   (qubit),
        .o_geom    (geom[t])
    );
  end

  task automatic compare(string what, int seen, int expected, int d, int t, int q);
    checks++;
    if (seen != expected) begin
      errors++;
      $error("d %0d type %0d qubit %0d: %s is %0d, expected %0d", d, t, q, what, seen, expected);
    end
  endtask

  initial begin
    int    handle;
    int    fields;
    int    entries;
    int    d;
    int    t;
    int    q;
    int    pair;
    int    second;
    int    anc     [2];
    int    slot    [2];
    string vectors;

    if (!$value$plusargs("vectors=%s", vectors)) begin
      vectors = "mark_geom_vectors.txt";
    end
    handle = $fopen(vectors, "r");
    if (handle == 0) begin
      $display("FAIL: cannot open %s", vectors);
      $fatal(1, "no vectors");
    end
    $display("mark_geom: checking against %s", vectors);

    entries = 0;
    while (!$feof(
        handle
    )) begin
      fields = $fscanf(
          handle,
          "%d %d %d %d %d %d %d %d %d",
          d,
          t,
          q,
          pair,
          second,
          anc[0],
          anc[1],
          slot[0],
          slot[1]
      );
      if (fields != 9) begin
        break;
      end

      // Refuse an entry out of order
      if (q != entries % DATA_SLOTS || t != (entries / DATA_SLOTS) % TYPES
          || d != MIN_DISTANCE + 2 * (entries / (DATA_SLOTS * TYPES))) begin
        $display("FAIL: vector entry %0d malformed (d %0d type %0d qubit %0d)", entries, d, t, q);
        $fatal(1, "bad vectors");
      end

      // Look the qubit up
      distance = DIST_W'(d);
      qubit    = DATA_W'(q);
      #1;
      entries++;
      compare("pair", int'(geom[t].pair), pair, d, t, q);
      compare("second", int'(geom[t].second), second, d, t, q);
      for (int k = 0; k < 2; k++) begin
        compare($sformatf("ancilla %0d", k), int'(geom[t].anc[k]), anc[k], d, t, q);
        compare($sformatf("slot %0d", k), int'(geom[t].slot[k]), slot[k], d, t, q);
      end
      if (entries % (DATA_SLOTS * TYPES) == 0) begin
        $display("mark_geom: d %0d done, %0d checks, %0d errors", d, checks, errors);
      end
    end
    $fclose(handle);

    if (entries != (MAX_DISTANCE - MIN_DISTANCE + 2) / 2 * TYPES * DATA_SLOTS) begin
      $display("FAIL: %0d vector entries read", entries);
      $fatal(1, "short vectors");
    end
    // Expect no node at a distance that the code does not have
    for (int d_bad = 0; d_bad < (1 << DIST_W); d_bad++) begin
      if (d_bad % 2 == 1 && d_bad >= MIN_DISTANCE && d_bad <= MAX_DISTANCE) begin
        continue;
      end
      distance = DIST_W'(d_bad);
      for (int q = 0; q < DATA_SLOTS; q += 17) begin
        qubit = DATA_W'(q);
        #1;
        for (int t = 0; t < TYPES; t++) begin
          checks++;
          if (geom[t] != '0) begin
            errors++;
            $error("distance %0d type %0d qubit %0d: entry %h, expected none", d_bad, t, q,
                   geom[t]);
          end
        end
      end
    end
    $display("mark_geom: illegal distances give no node, %0d checks, %0d errors", checks, errors);

    if (errors != 0) begin
      $display("FAIL: %0d of %0d checks failed", errors, checks);
      $fatal(1, "mismatch");
    end
    $display("PASS: %0d checks on %0d qubit entries", checks, entries);
    $finish;
  end

endmodule
