package rsy_dd_ref_pkg;
  `include "rsy_dd_params.vh"

  localparam int unsigned RSY_DD_REF_SAMPLE_MAX = 65535;
  localparam int unsigned RSY_DD_REF_RULES = 12;

  typedef struct {
    longint unsigned in_base;
    longint unsigned out_base;
    longint unsigned table_base;
    longint unsigned in_pitch;
    longint unsigned out_pitch;
    int unsigned len;
    int unsigned tout;
    int unsigned c;
    int unsigned s;
    int unsigned k;
    int unsigned shift;
    bit narrow;
    bit use_table;
    bit [31:0] tag;
  } rsy_dd_desc_t;

  typedef struct {
    longint unsigned address;
    int unsigned beats;
  } rsy_dd_burst_t;

  // descriptor layout

  function automatic bit [511:0] rsy_dd_desc_encode(rsy_dd_desc_t desc);
    bit [511:0] words = '0;
    words[32*RSY_DD_DW_IN_LO+:32] = desc.in_base[31:0];
    words[32*RSY_DD_DW_IN_HI+:8] = desc.in_base[39:32];
    words[32*RSY_DD_DW_OUT_LO+:32] = desc.out_base[31:0];
    words[32*RSY_DD_DW_OUT_HI+:8] = desc.out_base[39:32];
    words[32*RSY_DD_DW_TABLE_LO+:32] = desc.table_base[31:0];
    words[32*RSY_DD_DW_TABLE_HI+:8] = desc.table_base[39:32];
    words[32*RSY_DD_DW_IN_PITCH+:32] = desc.in_pitch[31:0];
    words[32*RSY_DD_DW_OUT_PITCH+:32] = desc.out_pitch[31:0];
    words[32*RSY_DD_DW_LEN+:25] = desc.len[24:0];
    words[32*RSY_DD_DW_TOUT+:25] = desc.tout[24:0];
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_C+:4] = desc.c[3:0];
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_S+:4] = desc.s[3:0];
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_K+:3] = desc.k[2:0];
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_SHIFT+:RSY_DD_SHIFT_FIELD_W] =
        desc.shift[RSY_DD_SHIFT_FIELD_W-1:0];
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_NARROW] = desc.narrow;
    words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_TABLE] = desc.use_table;
    words[32*RSY_DD_DW_TAG+:32] = desc.tag;
    return words;
  endfunction

  // unlisted words and bits are ignored
  function automatic rsy_dd_desc_t rsy_dd_desc_decode(bit [511:0] words);
    rsy_dd_desc_t desc;
    desc.in_base = {words[32*RSY_DD_DW_IN_HI+:8], words[32*RSY_DD_DW_IN_LO+:32]};
    desc.out_base = {words[32*RSY_DD_DW_OUT_HI+:8], words[32*RSY_DD_DW_OUT_LO+:32]};
    desc.table_base = {words[32*RSY_DD_DW_TABLE_HI+:8], words[32*RSY_DD_DW_TABLE_LO+:32]};
    desc.in_pitch = words[32*RSY_DD_DW_IN_PITCH+:32];
    desc.out_pitch = words[32*RSY_DD_DW_OUT_PITCH+:32];
    desc.len = words[32*RSY_DD_DW_LEN+:25];
    desc.tout = words[32*RSY_DD_DW_TOUT+:25];
    desc.c = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_C+:4];
    desc.s = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_S+:4];
    desc.k = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_K+:3];
    desc.shift = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_SHIFT+:RSY_DD_SHIFT_FIELD_W];
    desc.narrow = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_NARROW];
    desc.use_table = words[32*RSY_DD_DW_SHAPE+RSY_DD_SF_TABLE];
    desc.tag = words[32*RSY_DD_DW_TAG+:32];
    return desc;
  endfunction

  // validation: bit n set when numbered rule n fails
  function automatic bit [RSY_DD_REF_RULES:1] rsy_dd_failing_rules(rsy_dd_desc_t desc);
    bit [RSY_DD_REF_RULES:1] failing = '0;
    longint unsigned bytes_per_sample = desc.narrow ? 1 : 2;
    longint unsigned reach;

    failing[1] = desc.in_base % 64 != 0 || desc.out_base % 64 != 0
        || (desc.use_table && desc.table_base % 64 != 0);
    failing[2] = desc.in_pitch % 64 != 0 || desc.out_pitch % 64 != 0;
    failing[3] = desc.c < RSY_DD_LOG2R || desc.c > RSY_DD_C_LOG2_MAX;
    failing[4] = desc.k < 1 || desc.k > RSY_DD_LOG2R;
    failing[5] = desc.s + desc.k > desc.c;
    failing[6] = desc.shift > 15;
    failing[7] = desc.use_table && desc.s != 0;
    failing[8] = desc.tout == 0 || desc.tout % RSY_DD_BEAT_S16 != 0;
    failing[9] = desc.len < 1 || desc.len > (1 << RSY_DD_LEN_LOG2_MAX);
    reach = longint'(desc.tout) + ((64'd1 << desc.k) - 1) * (64'd1 << desc.s);
    failing[10] = reach > desc.len;
    failing[11] = (longint'(desc.len) * bytes_per_sample + 63) / 64 * 64 > desc.in_pitch;
    failing[12] = 2 * longint'(desc.tout) > desc.out_pitch;
    return failing;
  endfunction

  // lowest numbered failing rule, 0 for a valid descriptor
  function automatic int unsigned rsy_dd_first_rule(rsy_dd_desc_t desc);
    bit [RSY_DD_REF_RULES:1] failing = rsy_dd_failing_rules(desc);
    for (int rule = 1; rule <= RSY_DD_REF_RULES; rule++) if (failing[rule]) return rule;
    return 0;
  endfunction

  // sum divided by 2^shift, to nearest with ties to even, then saturated
  function automatic int unsigned rsy_dd_round(longint unsigned sum, int unsigned shift,
                                               output bit saturated);
    longint unsigned quotient = sum >> shift;
    longint unsigned remainder = sum & ((64'd1 << shift) - 1);
    longint unsigned half = (shift > 0) ? (64'd1 << (shift - 1)) : 0;
    if (shift > 0 && (remainder > half || (remainder == half && quotient[0]))) quotient++;
    saturated = quotient > RSY_DD_REF_SAMPLE_MAX;
    return saturated ? RSY_DD_REF_SAMPLE_MAX : int'(quotient);
  endfunction

  // c(i, e), the staircase delay of term i in output row e of a pass of k steps
  function automatic int unsigned rsy_dd_stair(int unsigned i, int unsigned e, int unsigned k);
    int unsigned delay = 0;
    for (int unsigned l = 1; l <= k; l++) if (i[l-1]) delay += ((e >> (k - l)) + 1) / 2;
    return delay;
  endfunction

  // the beats of [first, first + bytes) as bursts that never leave a 512-byte block
  function automatic void rsy_dd_block_bursts(longint unsigned first, longint unsigned bytes,
                                              ref rsy_dd_burst_t bursts[$]);
    longint unsigned beat = first / RSY_DD_BEAT_BYTES * RSY_DD_BEAT_BYTES;
    longint unsigned last = (first + bytes - 1) / RSY_DD_BEAT_BYTES * RSY_DD_BEAT_BYTES;
    while (beat <= last) begin
      longint unsigned block_end = (beat / RSY_DD_BLOCK_BYTES + 1) * RSY_DD_BLOCK_BYTES;
      longint unsigned stop = (last + RSY_DD_BEAT_BYTES < block_end)
          ? last + RSY_DD_BEAT_BYTES : block_end;
      rsy_dd_burst_t burst;
      burst.address = beat;
      burst.beats = (stop - beat) / RSY_DD_BEAT_BYTES;
      bursts.push_back(burst);
      beat = stop;
    end
  endfunction

  // one pass as the ports see it
  class rsy_dd_ref_job;
    rsy_dd_desc_t desc;
    int unsigned rule;
    int unsigned status;
    int range_group = -1;
    int unsigned offsets[];
    int unsigned out[][];
    longint unsigned group_saturated[];
    bit computed = 0;

    function new(rsy_dd_desc_t desc);
      this.desc = desc;
      rule = rsy_dd_first_rule(desc);
      status = (rule != 0) ? RSY_DD_ST_INVALID : RSY_DD_ST_OK;
      offsets = new[channels()];
      foreach (offsets[r]) offsets[r] = 0;
    endfunction

    function int unsigned channels();
      return 1 << desc.c;
    endfunction

    function int unsigned groups();
      return channels() / RSY_DD_R;
    endfunction

    function int unsigned sample_bytes();
      return desc.narrow ? 1 : 2;
    endfunction

    function int unsigned window();
      return desc.tout + (1 << desc.k) - 1;
    endfunction

    // input row of term i of group g
    function int unsigned input_row(int unsigned g, int unsigned i);
      int unsigned m = g >> desc.s;
      int unsigned j = g & ((1 << desc.s) - 1);
      return ((m << desc.k) + i) * (1 << desc.s) + j;
    endfunction

    // first sample of the fetch window of term i of group g
    function longint unsigned window_start(int unsigned g, int unsigned i);
      int unsigned j = g & ((1 << desc.s) - 1);
      return longint'(i) * j + offsets[input_row(g, i)];
    endfunction

    // network row p of super-group q
    function void network_row(int unsigned q, int unsigned p, output int unsigned g,
                              output int unsigned i);
      g = q * (RSY_DD_R >> desc.k) + (p >> desc.k);
      i = p & ((1 << desc.k) - 1);
    endfunction

    // table entries, then the first super-group with a window past its row
    function void set_offsets(int unsigned entries[]);
      foreach (offsets[r]) offsets[r] = (r < entries.size()) ? entries[r] & 16'hffff : 0;
      find_range();
    endfunction

    function void find_range();
      range_group = -1;
      if (rule != 0 || !desc.use_table) return;
      for (int unsigned q = 0; q < groups() && range_group < 0; q++)
      for (int unsigned p = 0; p < RSY_DD_R; p++) begin
        int unsigned g;
        int unsigned i;
        network_row(q, p, g, i);
        if (window_start(g, i) + window() > desc.len) begin
          range_group = q;
          break;
        end
      end
      status = (range_group >= 0) ? RSY_DD_ST_RANGE : RSY_DD_ST_OK;
    endfunction

    // super-groups that produce output
    function int unsigned groups_run();
      if (rule != 0) return 0;
      return (range_group >= 0) ? range_group : groups();
    endfunction

    // output samples of every super-group that runs, from input rows of L samples each
    function void compute(ref int unsigned rows[][]);
      int unsigned terms = 1 << desc.k;
      int unsigned stair[][];
      stair = new[terms];
      foreach (stair[i]) begin
        stair[i] = new[terms];
        for (int unsigned e = 0; e < terms; e++) stair[i][e] = rsy_dd_stair(i, e, desc.k);
      end
      out = new[channels()];
      group_saturated = new[groups()];
      foreach (group_saturated[q]) group_saturated[q] = 0;

      for (int unsigned q = 0; q < groups_run(); q++)
      for (int unsigned p = 0; p < RSY_DD_R; p += terms) begin
        int unsigned g;
        int unsigned unused;
        int unsigned source[];
        longint unsigned start[];
        network_row(q, p, g, unused);
        source = new[terms];
        start  = new[terms];
        foreach (source[i]) begin
          source[i] = input_row(g, i);
          start[i]  = window_start(g, i);
        end
        for (int unsigned e = 0; e < terms; e++) begin
          int unsigned row = g * terms + e;
          out[row] = new[desc.tout];
          for (int unsigned t = 0; t < desc.tout; t++) begin
            longint unsigned sum = 0;
            bit saturated;
            for (int unsigned i = 0; i < terms; i++) begin
              int unsigned sample = rows[source[i]][start[i]+stair[i][e]+t];
              sum += desc.narrow ? (sample & 8'hff) : (sample & 16'hffff);
            end
            out[row][t] = rsy_dd_round(sum, desc.shift, saturated);
            if (saturated) group_saturated[q]++;
          end
        end
      end
      computed = 1;
    endfunction

    function longint unsigned saturated();
      longint unsigned total = 0;
      for (int unsigned q = 0; q < groups_run(); q++) total += group_saturated[q];
      return total;
    endfunction

    function longint unsigned samples_written();
      return longint'(groups_run()) * RSY_DD_R * desc.tout;
    endfunction

    // row bursts of one super-group, in network row order
    function void read_bursts(int unsigned q, ref rsy_dd_burst_t bursts[$]);
      for (int unsigned p = 0; p < RSY_DD_R; p++) begin
        int unsigned g;
        int unsigned i;
        longint unsigned row_base;
        network_row(q, p, g, i);
        row_base = desc.in_base + longint'(input_row(g, i)) * desc.in_pitch;
        rsy_dd_block_bursts(row_base + window_start(g, i) * sample_bytes(),
                            longint'(window()) * sample_bytes(), bursts);
      end
    endfunction

    function void table_bursts(ref rsy_dd_burst_t bursts[$]);
      if (rule == 0 && desc.use_table)
        rsy_dd_block_bursts(desc.table_base, 2 * channels(), bursts);
    endfunction

    function longint unsigned output_row_address(int unsigned row);
      return desc.out_base + longint'(row) * desc.out_pitch;
    endfunction

    // output bursts of the rows of one super-group
    function void write_bursts(int unsigned q, ref rsy_dd_burst_t bursts[$]);
      for (int unsigned row = q * RSY_DD_R; row < (q + 1) * RSY_DD_R; row++)
      rsy_dd_block_bursts(output_row_address(row), 2 * longint'(desc.tout), bursts);
    endfunction

    // output sample at a byte address inside the rows of a super-group that runs, or -1
    function int expected_at(longint unsigned address);
      longint unsigned offset;
      longint unsigned row;
      if (!computed || address < desc.out_base) return -1;
      offset = address - desc.out_base;
      row = offset / desc.out_pitch;
      offset = offset % desc.out_pitch;
      if (row >= longint'(groups_run()) * RSY_DD_R || offset >= 2 * longint'(desc.tout)) return -1;
      return out[row][offset/2];
    endfunction
  endclass

endpackage
