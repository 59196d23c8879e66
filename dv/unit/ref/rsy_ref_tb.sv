module rsy_ref_tb;
  import rsy_ref_pkg::*;
  import rsy_upstream_pkg::*;

  int unsigned failures = 0;
  int unsigned checks = 0;
  string outdir = "build/ref";
  int unsigned random_log2 = 14;
  int unsigned seed = 1;

  task automatic expect_eq(string what, int unsigned got, int unsigned want);
    checks++;
    if (got !== want) begin
      failures++;
      $error("%s: got %0d (0x%0h), expected %0d (0x%0h)", what, got, got, want, want);
    end
  endtask

  task automatic expect_bit(string what, bit got, bit want);
    expect_eq(what, 32'(got), 32'(want));
  endtask

  function automatic string bins_text(ref rsy_ref_cand_t cands[$]);
    string text = "";
    foreach (cands[i]) text = {text, $sformatf(" %0d/%0d", cands[i].bin, cands[i].level)};
    return text;
  endfunction

  task automatic expect_cands(string what, ref rsy_ref_cand_t got[$],
                              input int unsigned want_bins[], int unsigned want_levels[]);
    bit same;

    checks++;
    same = got.size() == want_bins.size();
    foreach (want_bins[i])
      if (same && (got[i].bin != want_bins[i] || got[i].level != want_levels[i])) same = 0;
    if (!same) begin
      failures++;
      $error("%s: got%s", what, bins_text(got));
    end
  endtask

  // single-level expectation on level 1
  task automatic expect_level1(string what, ref rsy_ref_cand_t got[$],
                               input int unsigned want_bins[]);
    int unsigned levels[];

    levels = new[want_bins.size()];
    foreach (levels[i]) levels[i] = 1;
    expect_cands(what, got, want_bins, levels);
  endtask

  // hand-worked terms and sums
  task automatic test_terms();
    rsy_ref_model model16 = new(16);
    rsy_ref_model model32 = new(32);
    int unsigned power[];
    int unsigned sums[][];

    power = '{100, 201, 50, 7, 0, 2, 6, 9};

    // N = 2: ties both ways
    expect_eq("A k1 h1 L1", model16.term(power, 1, 1, 1), 150);
    expect_eq("A k1 h2 L1", model16.term(power, 1, 2, 1), 201);
    expect_eq("A k3 h1 L1", model16.term(power, 3, 1, 1), 126);
    expect_eq("A S2(1)", model16.sum(power, 1, 1), 351);
    expect_eq("A S2(3)", model16.sum(power, 3, 1), 133);

    // N = 4, bins below N
    expect_eq("A k1 h1 L2", model16.term(power, 1, 1, 2), 125);
    expect_eq("A k1 h2 L2", model16.term(power, 1, 2, 2), 150);
    expect_eq("A k1 h3 L2", model16.term(power, 1, 3, 2), 176);
    expect_eq("A S4(1)", model16.sum(power, 1, 2), 652);
    expect_eq("A S4(0)", model16.sum(power, 0, 2), 400);
    expect_eq("A S2(0)", model16.sum(power, 0, 1), 200);
    expect_eq("A k5 h1 L2", model16.term(power, 5, 1, 2), 163);
    expect_eq("A k6 h1 L2", model16.term(power, 6, 1, 2), 126);
    expect_eq("A k5 h3 L2", model16.term(power, 5, 3, 2), 2);
    expect_eq("A k7 h1 L2", model16.term(power, 7, 1, 2), 88);

    // N = 8, end clamp at the last bin
    expect_eq("A k7 h8 L3", model16.term(power, 7, 8, 3), 9);
    expect_eq("A k7 h7 L3", model16.term(power, 7, 7, 3), 6);
    expect_eq("A k7 h4 L3", model16.term(power, 7, 4, 3), 4);
    expect_eq("A k3 h3 L3", model16.term(power, 3, 3, 3), 182);
    expect_eq("A k4 h1 L3", model16.term(power, 4, 1, 3), 150);
    expect_eq("A k5 h3 L3", model16.term(power, 5, 3, 3), 69);
    expect_eq("A S8(7)", model16.sum(power, 7, 3), 322);
    expect_eq("A S4(7)", model16.sum(power, 7, 2), 104);
    expect_eq("A S2(7)", model16.sum(power, 7, 1), 13);

    model16.all_sums(power, sums);
    expect_eq("A all S2(7)", sums[0][7], 13);
    expect_eq("A all S4(7)", sums[1][7], 104);
    expect_eq("A all S8(7)", sums[2][7], 322);
    expect_eq("A all S4(1)", sums[1][1], 652);
    expect_eq("A all S2(3)", sums[0][3], 133);
    expect_eq("A all S16(0)", sums[3][0], 1600);

    // ramp 2i at N = 4: term is round(k*h/2), ties at odd f
    power = '{0, 2, 4, 6, 8, 10, 12, 14};
    expect_eq("ramp2 k1 h1 L2", model16.term(power, 1, 1, 2), 0);
    expect_eq("ramp2 k1 h3 L2", model16.term(power, 1, 3, 2), 2);
    expect_eq("ramp2 k3 h3 L2", model16.term(power, 3, 3, 2), 4);
    expect_eq("ramp2 k5 h1 L2", model16.term(power, 5, 1, 2), 2);
    expect_eq("ramp2 k7 h1 L2", model16.term(power, 7, 1, 2), 4);
    expect_eq("ramp2 S4(1)", model16.sum(power, 1, 2), 5);
    expect_eq("ramp2 S4(3)", model16.sum(power, 3, 2), 15);
    expect_eq("ramp2 S4(5)", model16.sum(power, 5, 2), 25);

    // ramp 4i at N = 8 and 16i at N = 32: odd harmonics of bin 1 alternate
    power = '{0, 4, 8, 12};
    expect_eq("ramp4 k1 h5 L3", model16.term(power, 1, 5, 3), 2);
    expect_eq("ramp4 k1 h7 L3", model16.term(power, 1, 7, 3), 4);
    expect_eq("ramp4 S8(1)", model16.sum(power, 1, 3), 18);
    power = '{0, 16, 32, 48};
    expect_eq("ramp16 S32(1)", model32.sum(power, 1, 5), 264);
    model32.all_sums(power, sums);
    expect_eq("ramp16 all S32(1)", sums[4][1], 264);

    // two bins: every harmonic of bin 1 but the last interpolates, the last clamps
    power = '{0, 32};
    model32.all_sums(power, sums);
    expect_eq("two-bin S2(1)", sums[0][1], 48);
    expect_eq("two-bin S4(1)", sums[1][1], 80);
    expect_eq("two-bin S8(1)", sums[2][1], 144);
    expect_eq("two-bin S16(1)", sums[3][1], 272);
    expect_eq("two-bin S32(1)", sums[4][1], 528);
    expect_eq("two-bin h32", model32.term(power, 1, 32, 5), 32);

    // full scale fits the sum width
    power = new[64];
    foreach (power[i]) power[i] = 65535;
    model32.all_sums(power, sums);
    expect_eq("full scale S32", sums[4][63], 32 * 65535);
    model16.all_sums(power, sums);
    expect_eq("full scale S16", sums[3][63], 16 * 65535);
    expect_eq("sum width 32", (32 * 65535) >> model32.sum_width, 0);
    expect_eq("sum width 16", (16 * 65535) >> model16.sum_width, 0);
  endtask

  // hand-worked windows, plateaus and edges
  task automatic test_peaks();
    rsy_ref_model model = new(16);
    int unsigned sums[][];
    int unsigned thresh[];
    rsy_ref_cand_t cands[$];
    rsy_ref_cand_t accepted[$];
    int unsigned dropped;
    int unsigned level1[];

    // verilog_format: off
    level1 = '{9, 3, 5, 5, 5, 2, 8, 8, 1, 0, 0, 0, 4, 0, 6, 7,
               0, 0, 12, 0, 0, 0, 11, 0, 0, 0, 0, 0, 0, 3, 5, 5};
    // verilog_format: on
    sums = new[4];
    sums[0] = level1;
    for (int l = 1; l < 4; l++) sums[l] = new[32];
    thresh = '{0, 0, 0, 0};

    model.candidates(sums, thresh, 1, cands);
    expect_level1("W1", cands, '{0, 1, 2, 3, 4, 5, 6, 7, 8, 12, 14, 15, 18, 22, 29, 30, 31});
    model.candidates(sums, thresh, 2, cands);
    expect_level1("W2", cands, '{0, 2, 6, 12, 14, 15, 18, 22, 29, 30});
    model.candidates(sums, thresh, 3, cands);
    expect_level1("W3", cands, '{0, 2, 6, 12, 15, 18, 22, 30});
    model.candidates(sums, thresh, 4, cands);
    expect_level1("W4", cands, '{0, 6, 12, 15, 18, 22, 30});
    model.candidates(sums, thresh, 5, cands);
    expect_level1("W5", cands, '{0, 6, 15, 18, 22, 30});
    model.candidates(sums, thresh, 6, cands);
    expect_level1("W6", cands, '{0, 6, 15, 18, 22, 30});
    model.candidates(sums, thresh, 7, cands);
    expect_level1("W7", cands, '{0, 6, 18, 22, 30});
    model.candidates(sums, thresh, 8, cands);
    expect_level1("W8", cands, '{0, 6, 18, 30});

    // threshold is strict
    thresh = '{5, 0, 0, 0};
    model.candidates(sums, thresh, 1, cands);
    expect_level1("W1 T5", cands, '{0, 6, 7, 14, 15, 18, 22});
    model.candidates(sums, thresh, 3, cands);
    expect_level1("W3 T5", cands, '{0, 6, 15, 18, 22});
    expect_eq("W3 T5 sum of bin 15", cands[2].sum, 7);

    // (bin, level) order
    sums[1] = level1;
    sums[3] = level1;
    thresh  = '{0, 4, 0, 5};
    model.candidates(sums, thresh, 4, cands);
    expect_cands("W4 levels 1 2 4", cands,
                 '{0, 0, 0, 6, 6, 6, 12, 15, 15, 15, 18, 18, 18, 22, 22, 22, 30, 30},
                 '{1, 2, 4, 1, 2, 4, 1, 1, 2, 4, 1, 2, 4, 1, 2, 4, 1, 2});

    // quota cut-off
    thresh  = '{0, 0, 0, 0};
    sums[1] = new[32];
    sums[3] = new[32];
    model.candidates(sums, thresh, 1, cands);
    model.apply_spectrum_quota(cands, 5, accepted, dropped);
    expect_level1("quota 5", accepted, '{0, 1, 2, 3, 4});
    expect_eq("quota 5 dropped", dropped, 12);
    model.apply_spectrum_quota(cands, 0, accepted, dropped);
    expect_eq("quota 0 accepted", accepted.size(), 0);
    expect_eq("quota 0 dropped", dropped, 17);
    model.apply_spectrum_quota(cands, 17, accepted, dropped);
    expect_eq("quota 17 accepted", accepted.size(), 17);
    expect_eq("quota 17 dropped", dropped, 0);
    model.apply_spectrum_quota(cands, 100, accepted, dropped);
    expect_eq("quota 100 accepted", accepted.size(), 17);
    expect_eq("quota 100 dropped", dropped, 0);
  endtask

  task automatic test_formats();
    rsy_ref_model model32 = new(32);
    rsy_ref_model model16 = new(16);
    rsy_ref_cand_t cand;
    int unsigned record[4];
    int unsigned words[16];
    int unsigned thresh[];

    // validation
    expect_bit("valid", model32.descriptor_valid(64'h00_0000_1000, 1024, 3, 10, 10), 1);
    expect_bit("addr 128", model32.descriptor_valid(64'h00_0000_1080, 1024, 3, 10, 10), 0);
    expect_bit("addr high", model32.descriptor_valid(64'hab_0000_0100, 1024, 3, 10, 10), 1);
    expect_bit("nbins 0", model32.descriptor_valid(0, 0, 3, 10, 10), 0);
    expect_bit("nbins 16 large", model32.descriptor_valid(0, 16, 3, 10, 10), 0);
    expect_bit("nbins 32 large", model32.descriptor_valid(0, 32, 3, 10, 10), 1);
    expect_bit("nbins 48 large", model32.descriptor_valid(0, 48, 3, 10, 10), 0);
    expect_bit("nbins max large", model32.descriptor_valid(0, 1 << 23, 3, 10, 10), 1);
    expect_bit("nbins over large", model32.descriptor_valid(0, (1 << 23) + 32, 3, 10, 10), 0);
    expect_bit("nbins 16 small", model16.descriptor_valid(0, 16, 3, 10, 10), 1);
    expect_bit("nbins 24 small", model16.descriptor_valid(0, 24, 3, 10, 10), 0);
    expect_bit("nbins max small", model16.descriptor_valid(0, 1 << 21, 3, 10, 10), 1);
    expect_bit("nbins over small", model16.descriptor_valid(0, (1 << 21) + 16, 3, 10, 10), 0);
    expect_bit("W 0", model32.descriptor_valid(0, 1024, 0, 10, 10), 0);
    expect_bit("W 1", model32.descriptor_valid(0, 1024, 1, 10, 10), 1);
    expect_bit("W 8", model32.descriptor_valid(0, 1024, 8, 10, 10), 1);
    expect_bit("W 9", model32.descriptor_valid(0, 1024, 9, 10, 10), 0);
    expect_bit("W 15", model32.descriptor_valid(0, 1024, 15, 10, 10), 0);
    expect_bit("quota ring", model32.descriptor_valid(0, 1024, 3, 1024, 10), 1);
    expect_bit("quota over ring", model32.descriptor_valid(0, 1024, 3, 1025, 10), 0);
    expect_bit("quota 0", model32.descriptor_valid(0, 1024, 3, 0, 2), 1);
    expect_bit("quota 2^24", model32.descriptor_valid(0, 1024, 3, 1 << 24, 24), 1);

    // candidate record
    cand.bin   = 32'h5a_5a5a;
    cand.level = 4;
    cand.sum   = 32'h1f_ffff;
    model32.record_words(5, 32'h1234, 32'hbeef, cand, record);
    expect_eq("record w0", record[0], 32'h005a_5a5a);
    expect_eq("record w1", record[1], 32'h001f_ffff);
    expect_eq("record w2", record[2], 32'hbeef_1234);
    expect_eq("record w3", record[3], 32'h0000_0405);

    // completion record
    model32.completion_words(3, 32'hdead_beef, 16, 7, 2, 1, 1024, 99, words);
    expect_eq("completion w0", words[0], 32'h8000_0003);
    expect_eq("completion w1", words[1], 32'hdead_beef);
    expect_eq("completion w2", words[2], 16);
    expect_eq("completion w3", words[3], 7);
    expect_eq("completion w4", words[4], 2);
    expect_eq("completion w5", words[5], 1);
    expect_eq("completion w6", words[6], 1024);
    expect_eq("completion w7", words[7], 99);
    for (int i = 8; i < 16; i++) expect_eq($sformatf("completion w%0d", i), words[i], 0);

    // descriptors of both builds
    thresh = '{100, 200, 300, 400, 32'hff_ffff};
    model32.descriptor_words(64'hab_1234_5600, 32'h10_0000, 5, 32'h0102, 32'h0304, 32'hcafe_f00d,
                             thresh, words);
    expect_eq("descriptor w0", words[0], 32'h1234_5600);
    expect_eq("descriptor w1", words[1], 32'h0000_00ab);
    expect_eq("descriptor w2", words[2], 32'h0010_0000);
    expect_eq("descriptor w3", words[3], 5);
    expect_eq("descriptor w4", words[4], 32'h0304_0102);
    expect_eq("descriptor w5", words[5], 32'hcafe_f00d);
    expect_eq("descriptor w6", words[6], 100);
    expect_eq("descriptor w9", words[9], 400);
    expect_eq("descriptor w10", words[10], 32'h00ff_ffff);
    for (int i = 11; i < 16; i++) expect_eq($sformatf("descriptor w%0d", i), words[i], 0);
    thresh = '{1, 2, 3, 4};
    model16.descriptor_words(0, 16, 1, 0, 0, 0, thresh, words);
    expect_eq("small descriptor w9", words[9], 4);
    for (int i = 10; i < 16; i++) expect_eq($sformatf("small descriptor w%0d", i), words[i], 0);
  endtask

  task automatic test_upstream();
    rsy_spectrum_gen gen = new(seed);
    rsy_spectrum_gen twin = new(seed);
    rsy_spectrum_gen other = new(seed + 1);
    int unsigned power[];
    int unsigned copy[];
    int unsigned differ;
    longint unsigned total;

    // noise: seeded, mean 256
    gen.noise(65536, power);
    twin.noise(65536, copy);
    expect_bit("same seed", power == copy, 1);
    other.noise(65536, copy);
    differ = 0;
    foreach (power[i]) if (power[i] != copy[i]) differ++;
    expect_bit("other seed differs", differ > 60000, 1);
    total = 0;
    foreach (power[i]) total += 64'(power[i]);
    // the standard error of the mean is 1 LSB here
    expect_bit("noise mean near 256", (total / 65536 >= 248) && (total / 65536 <= 264), 1);

    // pulsar split between neighbours
    gen.constant(64, power, 0);
    gen.add_pulsar(power, 10.25, 2.0, 4);
    expect_eq("pulsar bin 10", power[10], 384);
    expect_eq("pulsar bin 11", power[11], 128);
    expect_eq("pulsar bin 20", power[20], 256);
    expect_eq("pulsar bin 21", power[21], 256);
    expect_eq("pulsar bin 30", power[30], 128);
    expect_eq("pulsar bin 31", power[31], 384);
    expect_eq("pulsar bin 41", power[41], 512);
    expect_eq("pulsar bin 42", power[42], 0);
    total = 0;
    foreach (power[i]) total += 64'(power[i]);
    expect_eq("pulsar total", 32'(total), 2048);

    // pulsar past the end and clamp
    gen.constant(32, power, 65000);
    gen.add_pulsar(power, 15.5, 100.0, 3);
    expect_eq("pulsar clamp", power[15], 65535);
    expect_eq("pulsar clamp upper", power[16], 65535);
    expect_eq("pulsar untouched", power[14], 65000);

    // directed shapes
    gen.ramp(6, power, 65530, 2);
    expect_eq("ramp size", power.size(), 6);
    expect_eq("ramp 0", power[0], 65530);
    expect_eq("ramp 2", power[2], 65534);
    expect_eq("ramp 3", power[3], 65535);
    gen.constant(4, power, 70000);
    expect_eq("constant clamp", power[3], 65535);
    gen.constant(16, power, 256);
    gen.plateau(power, 14, 5, 1000);
    expect_eq("plateau 13", power[13], 256);
    expect_eq("plateau 14", power[14], 1000);
    expect_eq("plateau 15", power[15], 1000);
    expect_eq("plateau size", power.size(), 16);
    gen.plateau(power, 3, 4, 777);
    expect_eq("inner plateau 2", power[2], 256);
    expect_eq("inner plateau 3", power[3], 777);
    expect_eq("inner plateau 6", power[6], 777);
    expect_eq("inner plateau 7", power[7], 256);
  endtask

  // Random spectra: the fast nested sums against sum() and term(), plus files that
  // check_ref.py compares with float64 and exact-rational Python models.
  task automatic test_random(int unsigned harmonics, int unsigned nbins);
    rsy_ref_model model = new(harmonics);
    rsy_spectrum_gen gen = new(seed * 7 + harmonics);
    int unsigned power[];
    int unsigned sums[][];
    int unsigned thresh[];
    rsy_ref_cand_t cands[$];
    int unsigned k;
    int unsigned h;
    int unsigned level;
    int unsigned window;
    int unsigned term;
    int unsigned mismatches;
    int fd;
    string prefix;

    prefix = $sformatf("%s/h%0d", outdir, harmonics);
    gen.noise(nbins, power);
    gen.add_pulsar(power, 37.3, 4.0, harmonics);
    gen.add_pulsar(power, nbins / 3.0 + 0.5, 8.0, 3);
    gen.add_pulsar(power, nbins / harmonics + 0.125, 20.0, harmonics);
    gen.plateau(power, nbins - 9, 9, 3000);
    model.all_sums(power, sums);

    // nested sums against direct sums
    mismatches = 0;
    for (int i = 0; i < 600; i++) begin
      k = (i < 100) ? i : (i < 200) ? nbins - 1 - (i - 100) : $urandom_range(nbins - 1);
      for (level = 1; level <= model.levels; level++) begin
        if (sums[level-1][k] != model.sum(power, k, level)) mismatches++;
        if (sums[level-1][k] >> model.sum_width != 0) mismatches++;
      end
    end
    expect_eq($sformatf("H%0d nested against direct", harmonics), mismatches, 0);

    // a term is the same on every level that has it
    mismatches = 0;
    for (int i = 0; i < 2000; i++) begin
      k = $urandom_range(nbins - 1);
      level = $urandom_range(model.levels - 1, 1);
      h = $urandom_range(1 << level, 1);
      term = model.term(power, k, h, level);
      if (term != model.term(power, k, 2 * h, level + 1)) mismatches++;
    end
    expect_eq($sformatf("H%0d term nesting", harmonics), mismatches, 0);

    model.dump_for_float_check({prefix, "_float.txt"}, power, sums);

    // sampled terms for the exact-rational check
    fd = $fopen({prefix, "_terms.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s_terms.txt", prefix);
    for (int i = 0; i < 4000; i++) begin
      k = (i < 200) ? i % 40 : (i < 400) ? nbins - 1 - i % 40 : $urandom_range(nbins - 1);
      level = $urandom_range(model.levels, 1);
      h = $urandom_range(1 << level, 1);
      $fdisplay(fd, "%0d %0d %0d %0d", k, h, level, model.term(power, k, h, level));
    end
    $fclose(fd);

    // candidates at random windows and thresholds
    fd = $fopen({prefix, "_cands.txt"}, "w");
    if (fd == 0) $fatal(1, "cannot write %s_cands.txt", prefix);
    thresh = new[model.levels];
    for (window = 1; window <= 8; window++) begin
      foreach (thresh[l]) thresh[l] = (2 << l) * 256 + $urandom_range(3 << l) * 64;
      model.candidates(sums, thresh, window, cands);
      $fwrite(fd, "window %0d thresh", window);
      foreach (thresh[l]) $fwrite(fd, " %0d", thresh[l]);
      $fdisplay(fd, " count %0d", cands.size());
      foreach (cands[i]) $fdisplay(fd, "%0d %0d %0d", cands[i].bin, cands[i].level, cands[i].sum);
    end
    $fclose(fd);
  endtask

  initial begin
    void'($value$plusargs("outdir=%s", outdir));
    void'($value$plusargs("random_log2=%d", random_log2));
    void'($value$plusargs("seed=%d", seed));

    test_terms();
    test_peaks();
    test_formats();
    test_upstream();
    test_random(32, 1 << random_log2);
    test_random(16, 1 << random_log2);

    if (failures != 0) $fatal(1, "rsy_ref_tb: %0d of %0d checks failed", failures, checks);
    $display("rsy_ref_tb: PASS %0d checks, random spectra of %0d bins", checks, 1 << random_log2);
    $finish;
  end

endmodule
