package rsy_tb_pkg;
  `include "rsy_params.vh"

  localparam int unsigned BEAT_BYTES = RSY_AXI_DW / 8;

  typedef enum int {
    REGION_SPECTRUM,
    REGION_DESC,
    REGION_CAND
  } region_kind_t;

  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    region_kind_t kind;
    int unsigned queue;
  } region_t;

  typedef struct {
    longint unsigned base;
    longint unsigned bytes;
    bit [1:0] resp;
  } error_range_t;

  // error count shared by every checker of the testbench
  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void fail(string message);
    error_count++;
    if (error_count <= error_print_limit) $error("%s", message);
  endfunction

  // xorshift generator, so a seed gives the same run in every simulator
  class rsy_rand;
    longint unsigned state;

    function new(int unsigned seed, int unsigned stream);
      state = 64'h9e3779b97f4a7c15 ^ (longint'(seed) << 20);
      state ^= longint'(stream) * 64'hbf58476d1ce4e5b9;
      if (state == 0) state = 1;
      repeat (8) void'(next());
    endfunction

    function int unsigned next();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state[31:0] ^ state[63:32];
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + next() % (high - low + 1);
    endfunction

    function bit percent(int unsigned chance);
      return (next() % 100) < chance;
    endfunction
  endclass

  // sparse memory behind the AXI port, in 64-byte lines
  class rsy_mem;
    bit [511:0] lines[longint unsigned];
    region_t regions[$];
    error_range_t read_errors[$];
    error_range_t write_errors[$];

    function bit [511:0] read_line(longint unsigned address);
      longint unsigned index = address >> 6;
      if (lines.exists(index)) return lines[index];
      return '0;
    endfunction

    function void write_line(longint unsigned address, bit [511:0] data, bit [63:0] strobes);
      longint unsigned index = address >> 6;
      bit [511:0] line = read_line(address);
      for (int b = 0; b < 64; b++) if (strobes[b]) line[8*b+:8] = data[8*b+:8];
      lines[index] = line;
    endfunction

    function bit [31:0] read32(longint unsigned address);
      bit [511:0] line = read_line(address);
      return line[8*(address&60)+:32];
    endfunction

    function void write32(longint unsigned address, bit [31:0] value);
      bit [511:0] data = '0;
      data[8*(address&60)+:32] = value;
      write_line(address, data, 64'hf << (address & 60));
    endfunction

    function bit [15:0] read16(longint unsigned address);
      bit [511:0] line = read_line(address);
      return line[8*(address&62)+:16];
    endfunction

    function void fill(longint unsigned address, longint unsigned bytes, bit [31:0] pattern);
      for (longint unsigned a = address; a < address + bytes; a += 4) write32(a, pattern);
    endfunction

    function void fill_lines(longint unsigned address, longint unsigned bytes, bit [31:0] pattern);
      bit [511:0] line = {16{pattern}};
      for (longint unsigned index = address >> 6; index < (address + bytes + 63) >> 6; index++)
      lines[index] = line;
    endfunction

    function void write_spectrum(longint unsigned address, ref int unsigned power[]);
      bit [511:0] line;
      for (int unsigned line_index = 0; line_index * 32 < power.size(); line_index++) begin
        line = '0;
        for (int b = 0; b < 32; b++) begin
          if (line_index * 32 + b < power.size()) line[16*b+:16] = power[line_index*32+b][15:0];
        end
        lines[(address>>6)+line_index] = line;
      end
    endfunction

    function void add_region(longint unsigned base, longint unsigned bytes, region_kind_t kind,
                             int unsigned queue = 0);
      region_t region;
      region.base  = base;
      region.bytes = bytes;
      region.kind  = kind;
      region.queue = queue;
      regions.push_back(region);
    endfunction

    function void remove_regions(region_kind_t kind, longint unsigned base);
      for (int i = regions.size() - 1; i >= 0; i--)
      if (regions[i].kind == kind && regions[i].base == base) regions.delete(i);
    endfunction

    // index of the region holding the whole range, or -1
    function int find_region(longint unsigned address, longint unsigned bytes);
      foreach (regions[i])
      if (address >= regions[i].base && address + bytes <= regions[i].base + regions[i].bytes)
        return i;
      return -1;
    endfunction

    function void add_read_error(longint unsigned base, longint unsigned bytes, bit [1:0] resp);
      error_range_t range;
      range.base  = base;
      range.bytes = bytes;
      range.resp  = resp;
      read_errors.push_back(range);
    endfunction

    function void add_write_error(longint unsigned base, longint unsigned bytes, bit [1:0] resp);
      error_range_t range;
      range.base  = base;
      range.bytes = bytes;
      range.resp  = resp;
      write_errors.push_back(range);
    endfunction

    function bit [1:0] error_resp(ref error_range_t ranges[$], input longint unsigned address,
                                  longint unsigned bytes);
      foreach (ranges[i])
      if (address < ranges[i].base + ranges[i].bytes && ranges[i].base < address + bytes)
        return ranges[i].resp;
      return RSY_RESP_OKAY;
    endfunction
  endclass

  rsy_mem shared_memory_handle;

  function automatic rsy_mem shared_memory();
    if (shared_memory_handle == null) shared_memory_handle = new();
    return shared_memory_handle;
  endfunction

  function automatic int unsigned plusarg_int(string name, int unsigned default_value);
    int unsigned value;
    if ($value$plusargs({name, "=%d"}, value)) return value;
    return default_value;
  endfunction
endpackage
