// Read decode and scrub write-back of one copy of a protected table
//
// Every read of the copy is decoded, and the field, its verdict and its address are
// registered for the reader. A scrub read that finds a corrected word keeps the word's clean
// code word for the next step, unless a newer write reaches that word first. dec_data_o and
// dec_double_o are the decode before the register, for a reader that has the slack.
module tsk_scrub_copy
  import tsk_pkg::*;
#(
    parameter  int unsigned DataW = 16,
    parameter  int unsigned Words = 512,
    localparam int unsigned CodeW = DataW + SecdedCheckW,
    localparam int unsigned AddrW = $clog2(Words)
) (
    input logic clk_i,
    input logic rst_ni,

    // RAM port as driven, with the scrubber's own accesses marked
    input logic             req_i,
    input logic             we_i,
    input logic [AddrW-1:0] addr_i,
    input logic             scrub_read_i,
    input logic             scrub_write_i,
    input logic [CodeW-1:0] rdata_i,

    input  logic [AddrW-1:0] scrub_addr_i,
    input  logic             drop_i,
    output logic             held_o,
    output logic [CodeW-1:0] held_code_o,

    output logic [DataW-1:0] dec_data_o,
    output logic             dec_double_o,

    output logic [DataW-1:0] data_o,
    output logic             single_o,
    output logic             double_o,
    output logic [AddrW-1:0] addr_o,
    output logic             scrubbed_o,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  // Decode
  logic [DataW-1:0] dec_data;
  logic dec_single;
  logic dec_double;

  tsk_secded_dec #(
      .DataW(DataW)
  ) u_dec (
      .code_i  (rdata_i),
      .data_o  (dec_data),
      .single_o(dec_single),
      .double_o(dec_double)
  );

  assign dec_data_o   = dec_data;
  assign dec_double_o = dec_double;

  // Decode register
  logic [AddrW-1:0] read_addr_q;
  logic [AddrW-1:0] addr_q;
  logic [DataW-1:0] data_q;
  logic single_q;
  logic double_q;
  logic scrub1_q;
  logic scrub2_q;

  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) read_addr_q <= addr_i;
    addr_q   <= read_addr_q;
    data_q   <= dec_data;
    single_q <= dec_single;
    double_q <= dec_double;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub1_q <= 1'b0;
      scrub2_q <= 1'b0;
    end else begin
      scrub1_q <= scrub_read_i;
      scrub2_q <= scrub1_q;
    end
  end

  assign data_o     = data_q;
  assign single_o   = single_q;
  assign double_o   = double_q;
  assign addr_o     = addr_q;
  assign scrubbed_o = scrub2_q;

  // Write-back. Any other write to the scrub address, from the read on, cancels it.
  logic hit;
  logic fresh_q;
  logic keep;
  logic held;
  logic held_d;
  logic [CodeW-1:0] held_code_q;
  logic [CodeW-1:0] clean_code;

  assign hit  = req_i && we_i && !scrub_write_i && (addr_i == scrub_addr_i);
  assign keep = scrub2_q && single_q && fresh_q && !hit && !drop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) fresh_q <= 1'b0;
    else fresh_q <= scrub_read_i || (fresh_q && !hit && !drop_i);
  end

  always_comb begin
    if (drop_i || hit || scrub_write_i) held_d = 1'b0;
    else if (keep) held_d = 1'b1;
    else held_d = held;
  end

  tsk_secded_enc #(
      .DataW(DataW)
  ) u_enc (
      .data_i(data_q),
      .code_o(clean_code)
  );

  always_ff @(posedge clk_i) begin
    if (keep) held_code_q <= clean_code;
  end

  tsk_tmr_reg #(
      .Width(1)
  ) u_held (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (1'b1),
      .d_i   (held_d),
      .q_o   (held),
      .err_o (tmr_err_o)
  );

  assign held_o = held;
  assign held_code_o = held_code_q;

  `TSK_ASSERT(a_scrub_read_port, scrub_read_i |-> req_i && !we_i && (addr_i == scrub_addr_i))
  `TSK_ASSERT(a_scrub_write_port, scrub_write_i |-> req_i && we_i && (addr_i == scrub_addr_i))
  `TSK_ASSERT(a_write_back_held, scrub_write_i |-> held)
  `TSK_COVER(c_keep, keep)
  `TSK_COVER(c_cancel, held && hit)
  `TSK_COVER(c_cancel_early, scrub2_q && single_q && !keep && !drop_i)

`ifndef SYNTHESIS
  // Model of the newest write to each scrubbed word: the word read last, and whether any write
  // other than its write-back has reached it since
  logic watch_q;
  logic touched_q;
  logic [AddrW-1:0] watch_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q   <= 1'b0;
      touched_q <= 1'b0;
    end else if (scrub_read_i) begin
      watch_q <= 1'b1;
      touched_q <= 1'b0;
      watch_addr_q <= addr_i;
    end else begin
      if (req_i && we_i && !scrub_write_i && (addr_i == watch_addr_q)) touched_q <= 1'b1;
      if (scrub_write_i) watch_q <= 1'b0;
    end
  end

  `TSK_ASSERT(a_write_back_word, scrub_write_i |-> watch_q && (addr_i == watch_addr_q))
  `TSK_ASSERT_NEVER(a_write_back_stale, scrub_write_i && touched_q)
`endif

endmodule
