// Sum of four moment sums, field by field, each wrapping at its jet width
//
// Each field is a carry-save add with kept segment sums, so the wide window sums get no carry
// across their full width. Unused terms are tied to zero.
module tsk_jettime_mom_add
  import tsk_pkg::*;
(
    input  jet_mom_t [3:0] term_i,
    output jet_mom_t       sum_o
);

  `include "tsk_assert.svh"

  // Field sums
  tsk_add4 #(
      .Width(JetS0W)
  ) u_s0 (
      .term_i({term_i[3].s0, term_i[2].s0, term_i[1].s0, term_i[0].s0}),
      .sum_o (sum_o.s0)
  );

  tsk_add4 #(
      .Width(JetS1W)
  ) u_s1 (
      .term_i({term_i[3].s1, term_i[2].s1, term_i[1].s1, term_i[0].s1}),
      .sum_o (sum_o.s1)
  );

  tsk_add4 #(
      .Width(JetS2W)
  ) u_s2 (
      .term_i({term_i[3].s2, term_i[2].s2, term_i[1].s2, term_i[0].s2}),
      .sum_o (sum_o.s2)
  );

  tsk_add4 #(
      .Width(JetEW)
  ) u_e (
      .term_i({term_i[3].e, term_i[2].e, term_i[1].e, term_i[0].e}),
      .sum_o (sum_o.e)
  );

  tsk_add4 #(
      .Width(JetEW)
  ) u_e_timed (
      .term_i({term_i[3].e_timed, term_i[2].e_timed, term_i[1].e_timed, term_i[0].e_timed}),
      .sum_o (sum_o.e_timed)
  );

endmodule
