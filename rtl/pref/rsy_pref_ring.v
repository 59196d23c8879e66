module rsy_pref_ring (
  clk,
  rst_n,
  alloc_valid,
  alloc_first,
  alloc_landed,
  land_valid,
  land_slot,
  release_valid,
  ring_free,
  ring_wrptr,
  ring_alloc,
  ring_landed,
  ring_first,
  ring_rdptr
);
  `include "rsy_params.vh"

  localparam SLOTS = RSY_RING_SLOTS;
  localparam SW = RSY_SLOT_W;

  input wire clk;
  input wire rst_n;
  input wire alloc_valid;
  input wire alloc_first;
  input wire alloc_landed;
  input wire land_valid;
  input wire [SW-1:0] land_slot;
  input wire release_valid;
  output wire ring_free;
  output wire [SW-1:0] ring_wrptr;
  output wire [SLOTS-1:0] ring_alloc;
  output wire [SLOTS-1:0] ring_landed;
  output wire [SLOTS-1:0] ring_first;
  output wire [SW-1:0] ring_rdptr;

  reg [SW:0] wrptr_q;
  reg [SW:0] rdptr_q;
  reg [SLOTS-1:0] alloc_q;
  reg [SLOTS-1:0] landed_q;
  reg [SLOTS-1:0] first_q;

  wire [SW:0] count;
  wire do_alloc;
  wire do_release;
  wire [SLOTS-1:0] alloc_mask;
  wire [SLOTS-1:0] land_mask;
  wire [SLOTS-1:0] release_mask;

  assign count = wrptr_q - rdptr_q;
  assign ring_free = (count != SLOTS[SW:0]);
  assign ring_wrptr = wrptr_q[SW-1:0];
  assign ring_rdptr = rdptr_q[SW-1:0];
  assign ring_alloc = alloc_q;
  assign ring_landed = landed_q;
  assign ring_first = first_q;

  // a release of a slot that has not landed is ignored and flagged by the checker
  assign do_alloc = alloc_valid && ring_free;
  assign do_release = release_valid && landed_q[rdptr_q[SW-1:0]];

  assign alloc_mask = do_alloc ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << wrptr_q[SW-1:0]) : {SLOTS{1'b0}};
  assign land_mask = land_valid ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << land_slot) : {SLOTS{1'b0}};
  assign release_mask = do_release ? ({{(SLOTS - 1) {1'b0}}, 1'b1} << rdptr_q[SW-1:0]) :
      {SLOTS{1'b0}};

  // pointers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wrptr_q <= {(SW + 1) {1'b0}};
      rdptr_q <= {(SW + 1) {1'b0}};
    end else begin
      if (do_alloc) begin
        wrptr_q <= wrptr_q + 1'b1;
      end
      if (do_release) begin
        rdptr_q <= rdptr_q + 1'b1;
      end
    end
  end

  // slot state
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q  <= {SLOTS{1'b0}};
      landed_q <= {SLOTS{1'b0}};
      first_q  <= {SLOTS{1'b0}};
    end else begin
      alloc_q <= (alloc_q | alloc_mask) & ~release_mask;
      landed_q <= (landed_q | land_mask | (alloc_landed ? alloc_mask : {SLOTS{1'b0}})) &
          ~release_mask;
      first_q <= (first_q & ~release_mask & ~alloc_mask) |
          (alloc_first ? alloc_mask : {SLOTS{1'b0}});
    end
  end

endmodule
