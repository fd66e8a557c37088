// The RAM wrapper's flop/macro rule (the common-cells specification, "Flop or macro")
// computed from the specification's figures, against the functions of pip_ram_pkg
// (ram_macro_select, ram_use_macro). Reference: a stored flop bit costs 0.77 um^2; the macro
// footprints of the table (fakeregfile_32x46 209.7, fakeregfile_64x64 395.5,
// fakeregfile_128x64 464.7 um^2); the cheapest macro set among the macros at least WORDS deep
// (ceil(WIDTH / macro width) copies, first in table order on a tie); macros when
// WORDS * WIDTH * 0.77 >= copies * footprint, always above 4,096 bits; no macro deep enough
// (WORDS > 128): flops up to 4,096 bits. Checked: every WORDS 2..300 x WIDTH 1..300, and the
// RAMs of the table "Where the rule puts the RAMs" against the implementation and macro count
// that table states.
class common_ram_rule;
  // Table order; footprints in 0.01 um^2, flop bit in 0.01 um^2
  static int unsigned M_DEPTH[3] = '{32, 64, 128};
  static int unsigned M_WIDTH[3] = '{46, 64, 64};
  static longint unsigned M_FOOT[3] = '{20970, 39550, 46470};
  static longint unsigned FLOP_BIT = 77;

  static function int unsigned tiles(int unsigned width, int unsigned mw);
    return (width + mw - 1) / mw;
  endfunction

  static function int spec_select(int unsigned words, int unsigned width);
    int best = -1;
    longint unsigned best_a = 0;
    for (int m = 0; m < 3; m++) begin
      longint unsigned a = longint'(tiles(width, M_WIDTH[m])) * M_FOOT[m];
      if (M_DEPTH[m] >= words && (best < 0 || a < best_a)) begin
        best   = m;
        best_a = a;
      end
    end
    return best;
  endfunction

  static function bit spec_macro(int unsigned words, int unsigned width);
    int m = spec_select(words, width);
    if (words * width > 4096) return 1'b1;
    if (m < 0) return 1'b0;
    return longint'(words) * longint'(width) * FLOP_BIT >= longint'(tiles(
        width, M_WIDTH[m]
    )) * M_FOOT[m];
  endfunction

  // One geometry; returns the number of mismatches (printed).
  static function int unsigned check_one(int unsigned words, int unsigned width, string what);
    int unsigned bad = 0;
    if (pip_ram_pkg::ram_macro_select(words, width) != spec_select(words, width)) begin
      $display("rule: %s %0d x %0d: ram_macro_select %0d, specification %0d", what, words, width,
               pip_ram_pkg::ram_macro_select(words, width), spec_select(words, width));
      bad++;
    end
    if (pip_ram_pkg::ram_use_macro(words, width) != spec_macro(words, width)) begin
      $display("rule: %s %0d x %0d: ram_use_macro %0d, specification %0d", what, words, width,
               pip_ram_pkg::ram_use_macro(words, width), spec_macro(words, width));
      bad++;
    end
    return bad;
  endfunction

  // A RAM of the specification's placement table: implementation (1 macros) and copies of
  // macro m (table index) as the table states.
  static function int unsigned check_table(int unsigned words, int unsigned width, bit macro, int m,
                                           int unsigned copies, string what);
    int unsigned bad = check_one(words, width, what);
    if (spec_macro(words, width) != macro) begin
      $display("rule: %s %0d x %0d: the rule gives %s, the placement table %s", what, words, width,
               spec_macro(words, width) ? "macros" : "flops", macro ? "macros" : "flops");
      bad++;
    end
    if (macro && (spec_select(
            words, width
        ) != m || (width + M_WIDTH[m] - 1) / M_WIDTH[m] != copies)) begin
      $display("rule: %s %0d x %0d: the rule gives macro %0d, the table %0d x macro %0d", what,
               words, width, spec_select(words, width), copies, m);
      bad++;
    end
    return bad;
  endfunction

  // Every check; returns the number of mismatches.
  static function int unsigned check_all();
    int unsigned bad = 0;
    int unsigned n_macro = 0;
    int unsigned n_flop = 0;
    for (int unsigned w = 2; w <= 300; w++) begin
      for (int unsigned b = 1; b <= 300; b++) begin
        int unsigned e = check_one(w, b, "sweep");
        bad += e;
        if (spec_macro(w, b)) n_macro++;
        else n_flop++;
        if (bad > 20) return bad;
      end
    end
    // Where the rule puts the RAMs (Sensor-Hub, Edge-DSP)
    bad += check_table(8, 72, 1'b1, 0, 2, "VRF bank SH");
    bad += check_table(16, 72, 1'b1, 0, 2, "VRF bank ED");
    bad += check_table(128, 128, 1'b1, 2, 2, "read data buffer SH");
    bad += check_table(128, 256, 1'b1, 2, 4, "read data buffer ED bank");
    bad += check_table(6, 140, 1'b0, 0, 0, "ARITH0 body SH");
    bad += check_table(6, 271, 1'b0, 0, 0, "ARITH0 body ED");
    bad += check_table(7, 145, 1'b0, 0, 0, "ARITH1 body SH");
    bad += check_table(7, 276, 1'b1, 0, 6, "ARITH1 body ED");
    bad += check_table(9, 144, 1'b1, 0, 4, "ARITH2 body SH");
    bad += check_table(9, 275, 1'b1, 0, 6, "ARITH2 body ED");
    bad += check_table(11, 144, 1'b1, 0, 4, "PERM body SH");
    bad += check_table(11, 275, 1'b1, 0, 6, "PERM body ED");
    bad += check_table(3, 139, 1'b0, 0, 0, "LSU body SH");
    bad += check_table(3, 270, 1'b0, 0, 0, "LSU body ED");
    $display("rule: %0d geometries swept (%0d macros, %0d flops), %0d mismatches", 299 * 300,
             n_macro, n_flop, bad);
    return bad;
  endfunction
endclass
