// Scrub address of one table kind, shared by every copy of the table
//
// A step in the scrub slot either reads the word at the address in every copy, or, when a copy
// holds a corrected word from that read, writes the held words back. The address moves on
// after a write step, or three cycles after a read step once the copies have decided that
// none of them keeps a word. The LUT bus, the servo and memory initialization take the table
// first, and a step that finds it taken is lost.
module tsk_scrub
  import tsk_pkg::*;
#(
    parameter  int unsigned Words = 512,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,

    input logic en_i,
    input logic restart_i,
    input logic step_i,
    input logic taken_i,
    input logic held_i,

    output logic             read_o,
    output logic             write_o,
    output logic [AddrW-1:0] addr_o,
    output logic             tmr_err_o
);

  `include "tsk_assert.svh"

  // Cycles from a read step to the copies' held flags
  localparam int unsigned KeepDelay = 3;

  logic go;
  logic [KeepDelay-1:0] read_q;

  assign go = step_i && en_i && !restart_i && !taken_i;
  assign read_o = go && !held_i;
  assign write_o = go && held_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_q <= '0;
    else if (restart_i || !en_i) read_q <= '0;
    else read_q <= {read_q[KeepDelay-2:0], read_o};
  end

  // Address
  logic [AddrW-1:0] addr;
  logic [AddrW-1:0] next_addr;
  logic advance;

  assign next_addr = (addr == AddrW'(Words - 1)) ? '0 : addr + 1'b1;
  assign advance   = write_o || (read_q[KeepDelay-1] && !held_i);

  tsk_tmr_reg #(
      .Width(AddrW)
  ) u_addr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (restart_i || advance),
      .d_i   (restart_i ? '0 : next_addr),
      .q_o   (addr),
      .err_o (tmr_err_o)
  );

  assign addr_o = addr;

  `TSK_ASSERT_ELAB(a_words, Words >= 2 && Words <= (1 << UpsetAddrW))
  `TSK_ASSERT_NEVER(a_step_spacing, step_i && (|read_q))
  `TSK_ASSERT(a_addr_range, 32'(addr) < Words)
  `TSK_COVER(c_step_lost, step_i && en_i && taken_i)
  `TSK_COVER(c_write_step, write_o)
  `TSK_COVER(c_wrap, advance && (addr == AddrW'(Words - 1)))

endmodule
