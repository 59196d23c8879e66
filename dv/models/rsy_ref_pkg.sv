package rsy_ref_pkg;

  typedef struct {
    int unsigned bin;
    int unsigned level;
    int unsigned sum;
  } rsy_ref_cand_t;

  localparam int unsigned RSY_REF_P_MAX = 65535;
  localparam int unsigned RSY_REF_WINDOW_MAX = 8;
  localparam int unsigned RSY_REF_NOT_OBSERVED = 32'hffff_ffff;

  class rsy_ref_model;
    int unsigned harmonics;
    int unsigned levels;
    int unsigned beat_bins;
    int unsigned max_bins_log2;
    int unsigned queues;
    int unsigned sum_width;

    function new(int unsigned harmonics);
      this.harmonics = harmonics;
      case (harmonics)
        32: begin
          levels = 5;
          beat_bins = 32;
          max_bins_log2 = 23;
          queues = 8;
          sum_width = 21;
        end
        16: begin
          levels = 4;
          beat_bins = 16;
          max_bins_log2 = 21;
          queues = 4;
          sum_width = 20;
        end
        default: $fatal(1, "rsy_ref_model: %0d harmonics is not a build", harmonics);
      endcase
    endfunction

    // round_half_even(num / 2^shift)
    static function int unsigned round_shift(longint unsigned num, int unsigned shift);
      longint unsigned quotient;
      longint unsigned remainder;
      longint unsigned half;

      if (shift == 0) return int'(num);
      quotient = num >> shift;
      remainder = num & ((64'd1 << shift) - 1);
      half = 64'd1 << (shift - 1);
      if (remainder > half || (remainder == half && quotient[0])) quotient++;
      return int'(quotient);
    endfunction

    function int unsigned term(ref int unsigned power[], input int unsigned k, int unsigned h,
                               int unsigned level);
      longint unsigned n;
      longint unsigned index;
      longint unsigned whole;
      longint unsigned frac;
      longint unsigned low;
      longint unsigned high;
      int unsigned nbins;

      nbins = power.size();
      n = 64'd1 << level;
      if (level < 1 || level > levels || h < 1 || 64'(h) > n || k >= nbins) begin
        $error("rsy_ref_model.term: k %0d h %0d level %0d outside a %0d-bin spectrum", k, h, level,
               nbins);
        return 0;
      end

      index = longint'(k) * h;
      whole = index >> level;
      frac  = index & (n - 1);
      low   = 64'(power[whole]);
      high  = 64'((whole + 1 == 64'(nbins)) ? power[nbins-1] : power[whole+1]);
      if (low > 64'(RSY_REF_P_MAX) || high > 64'(RSY_REF_P_MAX))
        $error("rsy_ref_model.term: power above 16 bits near bin %0d", whole);
      return round_shift((n - frac) * low + frac * high, level);
    endfunction

    function int unsigned sum(ref int unsigned power[], input int unsigned k, int unsigned level);
      int unsigned total;

      total = 0;
      for (int unsigned h = 1; h <= (1 << level); h++) total += term(power, k, h, level);
      return total;
    endfunction

    // Every term is formed once at the top level (denominator H) and shared by the
    // levels that use it. Harmonic h of level L is harmonic h*H/N there, and the
    // rounding of both is identical because numerator and denominator scale alike.
    function void all_sums(ref int unsigned power[], ref int unsigned sums[][]);
      int unsigned nbins;
      int unsigned top_terms[];
      longint unsigned index;
      longint unsigned whole;
      longint unsigned frac;
      longint unsigned low;
      longint unsigned high;
      int unsigned step;
      int unsigned total;

      nbins = power.size();
      sums  = new[levels];
      foreach (sums[l]) sums[l] = new[nbins];
      top_terms = new[harmonics + 1];

      foreach (power[i]) begin
        if (power[i] > RSY_REF_P_MAX) begin
          $error("rsy_ref_model.all_sums: power[%0d] = %0d is above 16 bits", i, power[i]);
          return;
        end
      end

      for (int unsigned k = 0; k < nbins; k++) begin
        index = 0;
        for (int unsigned h = 1; h <= harmonics; h++) begin
          index += 64'(k);
          whole = index >> levels;
          frac = index & 64'(harmonics - 1);
          low = 64'(power[whole]);
          high = 64'((whole + 1 == 64'(nbins)) ? power[nbins-1] : power[whole+1]);
          top_terms[h] = round_shift((64'(harmonics) - frac) * low + frac * high, levels);
        end

        // nest the levels
        total = top_terms[harmonics/2] + top_terms[harmonics];
        sums[0][k] = total;
        for (int unsigned l = 2; l <= levels; l++) begin
          step = harmonics >> l;
          for (int unsigned h = step; h < harmonics; h += 2 * step) total += top_terms[h];
          sums[l-1][k] = total;
        end
      end
    endfunction

    function bit local_maximum(ref int unsigned sums[][], input int unsigned level_index,
                               int unsigned k, int unsigned window);
      int signed   first;
      int unsigned nbins;

      nbins = sums[level_index].size();
      first = int'(k) - int'(window / 2);
      for (int signed j = first; j < first + int'(window); j++) begin
        if (j < 0 || j >= int'(nbins) || j == int'(k)) continue;
        if (j < int'(k) && !(sums[level_index][k] > sums[level_index][j])) return 0;
        if (j > int'(k) && !(sums[level_index][k] >= sums[level_index][j])) return 0;
      end
      return 1;
    endfunction

    function void candidates(ref int unsigned sums[][], input int unsigned thresh[],
                             int unsigned window, ref rsy_ref_cand_t cands[$]);
      int unsigned   nbins;
      rsy_ref_cand_t cand;

      cands.delete();
      if (sums.size() != levels || thresh.size() != levels) begin
        $error("rsy_ref_model.candidates: %0d sum levels and %0d thresholds for %0d levels",
               sums.size(), thresh.size(), levels);
        return;
      end
      if (window < 1 || window > RSY_REF_WINDOW_MAX)
        $error("rsy_ref_model.candidates: window %0d is outside 1 to 8", window);
      nbins = sums[0].size();
      foreach (sums[l]) begin
        if (sums[l].size() != nbins) begin
          $error("rsy_ref_model.candidates: level %0d has %0d bins, level 1 has %0d", l + 1,
                 sums[l].size(), nbins);
          return;
        end
      end

      for (int unsigned k = 0; k < nbins; k++) begin
        for (int unsigned l = 0; l < levels; l++) begin
          if (sums[l][k] > thresh[l] && local_maximum(sums, l, k, window)) begin
            cand.bin   = k;
            cand.level = l + 1;
            cand.sum   = sums[l][k];
            cands.push_back(cand);
          end
        end
      end
    endfunction

    function void apply_spectrum_quota(ref rsy_ref_cand_t cands[$], input int unsigned quota,
                                       ref rsy_ref_cand_t accepted[$], output int unsigned dropped);
      accepted.delete();
      dropped = 0;
      foreach (cands[i]) begin
        if (accepted.size() < quota) accepted.push_back(cands[i]);
        else dropped++;
      end
    endfunction

    function bit descriptor_valid(longint unsigned spec_addr, int unsigned nbins,
                                  int unsigned window, int unsigned quota,
                                  int unsigned cand_size_log2);
      if (spec_addr % 256 != 0) return 0;
      if (nbins % beat_bins != 0 || nbins < beat_bins) return 0;
      if (longint'(nbins) > (64'd1 << max_bins_log2)) return 0;
      if (window < 1 || window > RSY_REF_WINDOW_MAX) return 0;
      if (longint'(quota) > (64'd1 << cand_size_log2)) return 0;
      return 1;
    endfunction

    // pack a value into a field and flag any bit that would be lost
    static function int unsigned field(string name, int unsigned value, int unsigned width,
                                       int unsigned lsb);
      longint unsigned mask;

      mask = (64'd1 << width) - 1;
      if ((64'(value) & ~mask) != 0)
        $error("rsy_ref_model: %s = 0x%0h does not fit in %0d bits", name, value, width);
      return int'((64'(value) & mask) << lsb);
    endfunction

    function void record_words(int unsigned queue_number, int unsigned beam, int unsigned dm,
                               rsy_ref_cand_t c, output int unsigned w[4]);
      if (c.level < 1 || c.level > levels) $error("rsy_ref_model: record level %0d", c.level);
      w[0] = field("bin", c.bin, 23, 0);
      w[1] = field("sum", c.sum, 21, 0);
      w[2] = field("beam", beam, 16, 0) | field("dm", dm, 16, 16);
      w[3] = field("queue", queue_number, 4, 0) | field("level", c.level, 3, 8);
    endfunction

    function void completion_words(int unsigned status, int unsigned tag, int unsigned first,
                                   int unsigned records, int unsigned drop_spectrum,
                                   int unsigned drop_interval, int unsigned bins_issued,
                                   int unsigned charge, output int unsigned w[16]);
      foreach (w[i]) w[i] = 0;
      w[0] = field("status", status, 3, 0) | 32'h8000_0000;
      w[1] = tag;
      w[2] = first;
      w[3] = records;
      w[4] = drop_spectrum;
      w[5] = drop_interval;
      w[6] = bins_issued;
      w[7] = charge;
    endfunction

    function void descriptor_words(
        longint unsigned spec_addr, int unsigned nbins, int unsigned window, int unsigned beam,
        int unsigned dm, int unsigned tag, int unsigned thresh[], output int unsigned w[16]);
      foreach (w[i]) w[i] = 0;
      if (thresh.size() != levels)
        $error(
            "rsy_ref_model.descriptor_words: %0d thresholds for %0d levels", thresh.size(), levels
        );
      w[0] = int'(spec_addr & 64'hffff_ffff);
      w[1] = field("spectrum address above bit 31", 32'(spec_addr >> 32), 8, 0);
      w[2] = field("nbins", nbins, 24, 0);
      w[3] = field("window", window, 4, 0);
      w[4] = field("beam", beam, 16, 0) | field("dm", dm, 16, 16);
      w[5] = tag;
      for (int unsigned l = 0; l < levels && l < thresh.size(); l++) begin
        w[6+l] = field("threshold", thresh[l], 24, 0);
      end
    endfunction

    // Text file read by rsy_float_model.py. A sum equal to RSY_REF_NOT_OBSERVED is
    // written as x and is skipped by the check.
    function void dump_for_float_check(string path, ref int unsigned power[],
                                       ref int unsigned observed_sums[][]);
      int fd;
      int unsigned nbins;

      nbins = power.size();
      if (observed_sums.size() != levels) begin
        $error("rsy_ref_model.dump_for_float_check: %0d levels of sums, expected %0d",
               observed_sums.size(), levels);
        return;
      end
      foreach (observed_sums[l]) begin
        if (observed_sums[l].size() != nbins) begin
          $error("rsy_ref_model.dump_for_float_check: level %0d has %0d sums for %0d bins", l + 1,
                 observed_sums[l].size(), nbins);
          return;
        end
      end

      fd = $fopen(path, "w");
      if (fd == 0) begin
        $error("rsy_ref_model.dump_for_float_check: cannot open %s", path);
        return;
      end
      $fdisplay(fd, "rsy_float_check 1");
      $fdisplay(fd, "harmonics %0d", harmonics);
      $fdisplay(fd, "nbins %0d", nbins);
      $fdisplay(fd, "power");
      foreach (power[i]) $fdisplay(fd, "%0d", power[i]);
      for (int unsigned l = 0; l < levels; l++) begin
        $fdisplay(fd, "sums %0d", l + 1);
        for (int unsigned i = 0; i < nbins; i++) begin
          if (observed_sums[l][i] == RSY_REF_NOT_OBSERVED) $fdisplay(fd, "x");
          else $fdisplay(fd, "%0d", observed_sums[l][i]);
        end
      end
      $fdisplay(fd, "end");
      $fclose(fd);
    endfunction
  endclass

endpackage
