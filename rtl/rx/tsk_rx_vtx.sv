// Vertex capture and z bin of each crossing
//
// The first vertex whose crossing number matches, in phases 0 to 10 of a crossing, is taken
// with its time. When the window closes we report it and count the z edges of the crossing's
// bank at or below its z over two more cycles.
module tsk_rx_vtx
  import tsk_pkg::*;
  import tsk_rx_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                  vtx_valid_i,
    input logic      [XingW-1:0] vtx_crossing_i,
    input logic      [   ZW-1:0] vtx_z_i,
    input logic                  vtx_t_valid_i,
    input vtx_time_t             vtx_t_i,

    input logic                                     launch_i,
    input logic                                     active_i,
    input xing_t                                    xing_i,
    input logic                                     window_end_i,
    input logic                                     bank_i,
    input logic  [SlotW-1:0]                        slot_i,
    input logic  [      1:0][NumZEdges-1:0][ZW-1:0] z_edge_i,

    output logic               vtx_done_o,
    output logic               vtx_taken_o,
    output logic      [ZW-1:0] vtx_taken_z_o,
    output logic               vtx_taken_t_valid_o,
    output vtx_time_t          vtx_taken_t_o,

    output logic              zbin_valid_o,
    output logic  [SlotW-1:0] zbin_slot_o,
    output logic              zbin_taken_o,
    output zbin_t             zbin_o
);

  `include "tsk_assert.svh"

  function automatic zbin_t count_ones(input logic [NumZEdges-1:0] bits);
    zbin_t total;
    total = '0;
    for (int unsigned index = 0; index < NumZEdges; index++) total += ZBinW'(bits[index]);
    return total;
  endfunction

  logic match;
  logic taken_q;
  logic [ZW-1:0] z_q;
  logic t_valid_q;
  vtx_time_t t_q;

  // Capture
  assign match = vtx_valid_i && (launch_i || active_i) && vtx_crossing_i == xing_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= 1'b0;
      z_q <= '0;
      t_valid_q <= 1'b0;
      t_q <= '0;
    end else if (launch_i) begin
      taken_q <= match;
      z_q <= match ? vtx_z_i : '0;
      t_valid_q <= match && vtx_t_valid_i;
      t_q <= match && vtx_t_valid_i ? vtx_t_i : '0;
    end else if (match && !taken_q) begin
      taken_q <= 1'b1;
      z_q <= vtx_z_i;
      t_valid_q <= vtx_t_valid_i;
      t_q <= vtx_t_valid_i ? vtx_t_i : '0;
    end
  end

  assign vtx_done_o = window_end_i;
  assign vtx_taken_o = taken_q;
  assign vtx_taken_z_o = z_q;
  assign vtx_taken_t_valid_o = t_valid_q;
  assign vtx_taken_t_o = t_q;

  // Edge compare
  logic [NumZEdges-1:0] at_or_below;
  logic [NumZEdges-1:0] at_or_below_q;
  logic compare_q;
  logic [SlotW-1:0] compare_slot_q;
  logic compare_taken_q;

  for (genvar edge_index = 0; edge_index < NumZEdges; edge_index++) begin : g_edge
    assign at_or_below[edge_index] = $signed(z_edge_i[bank_i][edge_index]) <= $signed(z_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_q <= 1'b0;
      zbin_valid_o <= 1'b0;
    end else begin
      compare_q <= window_end_i;
      zbin_valid_o <= compare_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_end_i) begin
      at_or_below_q   <= at_or_below;
      compare_slot_q  <= slot_i;
      compare_taken_q <= taken_q;
    end
    if (compare_q) begin
      zbin_o <= count_ones(at_or_below_q);
      zbin_slot_o <= compare_slot_q;
      zbin_taken_o <= compare_taken_q;
    end
  end

  `TSK_ASSERT_KNOWN(a_vtx_valid_known, vtx_valid_i)
  `TSK_ASSERT(a_vtx_fields_known, vtx_valid_i |-> !$isunknown({vtx_crossing_i, vtx_z_i,
                                                               vtx_t_valid_i}))
  `TSK_ASSERT(a_vtx_time_known, vtx_valid_i && vtx_t_valid_i |-> !$isunknown(vtx_t_i))
  `TSK_ASSERT(a_taken_z_zero, !taken_q |-> z_q == '0)
  `TSK_ASSERT(a_time_needs_vertex, t_valid_q |-> taken_q)
  `TSK_ASSERT(a_taken_t_zero, !t_valid_q |-> t_q == '0)
  `TSK_ASSERT(a_time_kept, taken_q && !launch_i |=> $stable({t_valid_q, t_q}))

endmodule
