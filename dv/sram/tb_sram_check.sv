// SRAM macro census

package tb_sram_pkg;
  string macro_paths[$];
endpackage

// Record the path of every kit macro
module tb_sram_macro;
  initial begin
    string path;
    path = $sformatf("%m");
    tb_sram_pkg::macro_paths.push_back(path.substr(0, path.len() - 14));
  end
endmodule

// Check that a wrapper past the flop limit is built from kit macros. The limit and the
// MACRO override are those of synthesis, restated here so that a wrapper that falls back
// to its own array fails the test.
module tb_sram_wrapper #(
    parameter int unsigned WORDS = 1,
    parameter int unsigned WIDTH = 1,
    parameter bit          MACRO = 1'b0
);
  localparam int unsigned FLOP_BITS_MAX = 4096;

  initial begin
    string wrapper;
    string path;
    int    found;
    path    = $sformatf("%m");
    wrapper = path.substr(0, path.len() - 16);
    #1;
    found = 0;
    foreach (tb_sram_pkg::macro_paths[k]) begin
      string macro;
      macro = tb_sram_pkg::macro_paths[k];
      if (macro.len() > wrapper.len() && macro.substr(0, wrapper.len()) == {wrapper, "."}) found++;
    end
    if (MACRO || WORDS * WIDTH > FLOP_BITS_MAX) begin
      if (found == 0) begin
        $error("%s: %0d x %0d bits but no SRAM macro inside", wrapper, WORDS, WIDTH);
      end else begin
        $display("sram: %s: %0d x %0d bits in %0d macros", wrapper, WORDS, WIDTH, found);
      end
    end else if (found != 0) begin
      $error("%s: %0d x %0d bits should be flops but holds %0d macros", wrapper, WORDS, WIDTH,
             found);
    end
  end
endmodule

bind RM_IHPSG13_1P_256x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_256x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_256x64_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_512x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_512x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_512x64_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_1024x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_1024x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_1P_1024x64_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_256x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_256x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_512x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_512x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_1024x16_c2_bm_bist tb_sram_macro u_sram_macro ();
bind RM_IHPSG13_2P_1024x32_c2_bm_bist tb_sram_macro u_sram_macro ();
bind amb_ram_1p tb_sram_wrapper #(
    .WORDS(WORDS),
    .WIDTH(WIDTH)
) u_sram_wrapper ();
bind amb_ram_2p tb_sram_wrapper #(
    .WORDS(WORDS),
    .WIDTH(WIDTH),
    .MACRO(MACRO)
) u_sram_wrapper ();
