module rsy_pref_ram (
  clk,
  rst_n,
  rtn_wr_valid,
  rtn_wr_pair,
  rtn_wr_bank,
  rtn_wr_addr,
  rtn_wr_data,
  lkp_rd_valid,
  lkp_rd_word,
  pref_rd_grant,
  pref_rd_dvalid,
  pref_rd_data
);
  `include "rsy_params.vh"

  localparam H = RSY_H;
  localparam PAIRS = RSY_PAIRS;
  localparam DW = RSY_RAM_DW;
  localparam AW = RSY_RAM_AW;
  localparam WW = RSY_RING_WORD_W;

  input wire clk;
  input wire rst_n;
  input wire rtn_wr_valid;
  input wire [RSY_PAIR_W-1:0] rtn_wr_pair;
  input wire [1:0] rtn_wr_bank;
  input wire [AW-1:0] rtn_wr_addr;
  input wire [2*DW-1:0] rtn_wr_data;
  input wire [H-1:0] lkp_rd_valid;
  input wire [H*WW-1:0] lkp_rd_word;
  output wire [H-1:0] pref_rd_grant;
  output wire [H-1:0] pref_rd_dvalid;
  output wire [H*DW-1:0] pref_rd_data;

  reg  [H-1:0] dvalid_q;
  reg  [H-1:0] bank_q;

  wire [H-1:0] word_bank;

  assign pref_rd_dvalid = dvalid_q;

  genvar pair;
  genvar bank;
  genvar lane;
  generate
    for (lane = 0; lane < H; lane = lane + 1) begin : g_lane
      assign word_bank[lane] = lkp_rd_word[lane*WW];
    end

    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      localparam LOW = pair;
      localparam HIGH = H - 1 - pair;

      wire [WW-1:0] low_word;
      wire [WW-1:0] high_word;
      wire [1:0] low_grant;
      wire [1:0] high_grant;
      wire [2*DW-1:0] rdata;

      assign low_word = lkp_rd_word[LOW*WW+:WW];
      assign high_word = lkp_rd_word[HIGH*WW+:WW];
      assign pref_rd_grant[LOW] = |low_grant;
      assign pref_rd_grant[HIGH] = |high_grant;

      for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
        wire write;
        wire low_req;
        wire high_req;
        wire low_win;
        wire high_win;
        wire enable;
        wire [AW-1:0] addr;
        reg turn_q;

        // the router always wins the bank, and the lanes alternate on a conflict
        assign write = rtn_wr_valid && (rtn_wr_pair == pair) && rtn_wr_bank[bank];
        assign low_req = lkp_rd_valid[LOW] && (low_word[0] == bank);
        assign high_req = lkp_rd_valid[HIGH] && (high_word[0] == bank);
        assign low_win = !write && low_req && (!high_req || !turn_q);
        assign high_win = !write && high_req && (!low_req || turn_q);
        assign low_grant[bank] = low_win;
        assign high_grant[bank] = high_win;
        assign enable = write || low_win || high_win;
        assign addr = write ? rtn_wr_addr :
            (high_win ? {1'b1, high_word[WW-1:1]} : {1'b0, low_word[WW-1:1]});

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            turn_q <= 1'b0;
          end else if (low_win && high_req) begin
            turn_q <= 1'b1;
          end else if (high_win && low_req) begin
            turn_q <= 1'b0;
          end
        end

        rsy_ram_sp #(
          .WIDTH(DW),
          .DEPTH(64),
          .AW   (AW)
        ) u_ram (
          .clk  (clk),
          .en   (enable),
          .we   (write),
          .addr (addr),
          .wdata(rtn_wr_data[bank*DW+:DW]),
          .rdata(rdata[bank*DW+:DW])
        );
      end

      assign pref_rd_data[LOW*DW+:DW]  = bank_q[LOW] ? rdata[DW+:DW] : rdata[0+:DW];
      assign pref_rd_data[HIGH*DW+:DW] = bank_q[HIGH] ? rdata[DW+:DW] : rdata[0+:DW];
    end
  endgenerate

  // read data follows the grant by one cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dvalid_q <= {H{1'b0}};
      bank_q   <= {H{1'b0}};
    end else begin
      dvalid_q <= pref_rd_grant;
      bank_q   <= word_bank;
    end
  end

endmodule
