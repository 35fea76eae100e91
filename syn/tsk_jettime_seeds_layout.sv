// Seed maps of jet timing for layout, with registered lookup ports
//
// The seed lookup is combinational from its row inputs to its seed outputs, and in the unit it
// sits between the eta stage's row count and its seed registers. Laid out alone, that path
// would take the input and output delays of the block's ports together, so the wrapper
// registers the lookup on both sides.
module tsk_jettime_seeds_layout
  import tsk_pkg::*;
  import tsk_jettime_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                      cand_valid_i,
    input logic  [              2:0] cand_group_i,
    input cand_t [SlotsPerGroup-1:0] cand_i,
    input seq_t                      cand_seq_i,

    input  logic                                        lookup_valid_i,
    input  seq_t                                        lookup_seq_i,
    input  row_index_t [RowsPerGroup-1:0]               lookup_row_i,
    output logic       [RowsPerGroup-1:0][CoreSize-1:0] lookup_seeds_o
);

  `include "tsk_assert.svh"

  // Lookup registers
  logic lookup_valid_q;
  seq_t lookup_seq_q;
  row_index_t [RowsPerGroup-1:0] lookup_row_q;
  logic [RowsPerGroup-1:0][CoreSize-1:0] lookup_seeds;
  logic [RowsPerGroup-1:0][CoreSize-1:0] lookup_seeds_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q <= 1'b0;
      lookup_seq_q   <= '0;
      lookup_row_q   <= '0;
      lookup_seeds_q <= '0;
    end else begin
      lookup_valid_q <= lookup_valid_i;
      lookup_seq_q   <= lookup_seq_i;
      lookup_row_q   <= lookup_row_i;
      lookup_seeds_q <= lookup_seeds;
    end
  end

  assign lookup_seeds_o = lookup_seeds_q;

  tsk_jettime_seeds u_seeds (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_valid_i  (cand_valid_i),
      .cand_group_i  (cand_group_i),
      .cand_i        (cand_i),
      .cand_seq_i    (cand_seq_i),
      .lookup_valid_i(lookup_valid_q),
      .lookup_seq_i  (lookup_seq_q),
      .lookup_row_i  (lookup_row_q),
      .lookup_seeds_o(lookup_seeds)
  );

endmodule
