// Upset counts, location and vote count
//
// The reports of the units are registered on entry, summed in a second stage and added into the
// saturating counts in a third, so a report shows in UPSET_CORR or UPSET_UNCORR three cycles
// after it reaches the port. A clearing write empties the stages that hold earlier reports
// together with the count, so the reports of its own cycle are the first counted after it. The
// location keeps the lowest word found in a cycle, and only while it holds none.
module tsk_ctrl_upset
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input upset_report_t [UpsetSources-1:0] upset_i,
    input logic [TmrUnits-1:0] tmr_err_i,
    input logic own_err_i,

    input logic clear_corr_i,
    input logic clear_uncorr_i,
    input logic clear_loc_i,
    input logic clear_vote_i,

    output logic found_o,
    output logic [UpsetStatW-1:0] corr_o,
    output logic [UpsetStatW-1:0] uncorr_o,
    output logic [31:0] loc_o,
    output logic [UpsetStatW-1:0] vote_o
);

  `include "tsk_assert.svh"

  localparam int unsigned SumW = UpsetCountW + $clog2(UpsetSources);
  localparam int unsigned KeyW = $bits(upset_mem_e) + UpsetCopyW + UpsetAddrW;

  typedef logic [KeyW-1:0] key_t;

  typedef struct packed {
    logic found;
    key_t key;
  } pick_t;

  function automatic logic [UpsetStatW-1:0] saturate(input logic [UpsetStatW-1:0] count,
                                                     input logic [SumW-1:0] step);
    logic [UpsetStatW:0] total;
    total = {1'b0, count} + (UpsetStatW + 1)'(step);
    return total[UpsetStatW] ? '1 : total[UpsetStatW-1:0];
  endfunction

  function automatic pick_t lower(input pick_t a, input pick_t b);
    if (!a.found) return b;
    if (!b.found) return a;
    return b.key < a.key ? b : a;
  endfunction

  // Entry
  upset_report_t [UpsetSources-1:0] report_q;
  logic own_err_q;
  logic err_seen_q;

  // The other units register their copies' differences once before the port, so ours wait a
  // cycle too, and one upset cycle anywhere counts once
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      report_q   <= '0;
      own_err_q  <= 1'b0;
      err_seen_q <= 1'b0;
    end else begin
      report_q   <= upset_i;
      own_err_q  <= own_err_i;
      err_seen_q <= |tmr_err_i || own_err_q;
    end
  end

  always_comb begin
    found_o = 1'b0;
    for (int unsigned s = 0; s < UpsetSources; s++) found_o |= upset_i[s].found;
  end

  // Sums and the lowest word found in the cycle
  logic [SumW-1:0] corr_sum, uncorr_sum;
  pick_t pick;

  always_comb begin
    corr_sum = '0;
    uncorr_sum = '0;
    pick = '0;
    for (int unsigned s = 0; s < UpsetSources; s++) begin
      corr_sum += SumW'(report_q[s].corrected);
      uncorr_sum += SumW'(report_q[s].uncorrectable);
      pick = lower(
        pick,
        '{found: report_q[s].found, key: {report_q[s].memory, report_q[s].copy, report_q[s].addr}}
      );
    end
  end

  logic [SumW-1:0] corr_sum_q, uncorr_sum_q;
  pick_t pick_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_sum_q   <= '0;
      uncorr_sum_q <= '0;
      pick_q       <= '0;
    end else begin
      corr_sum_q   <= clear_corr_i ? '0 : corr_sum;
      uncorr_sum_q <= clear_uncorr_i ? '0 : uncorr_sum;
      pick_q       <= clear_loc_i ? '0 : pick;
    end
  end

  // Counts and location
  logic [UpsetStatW-1:0] corr_q, uncorr_q, vote_q;
  pick_t loc_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q   <= '0;
      uncorr_q <= '0;
      vote_q   <= '0;
      loc_q    <= '0;
    end else begin
      corr_q   <= clear_corr_i ? '0 : saturate(corr_q, corr_sum_q);
      uncorr_q <= clear_uncorr_i ? '0 : saturate(uncorr_q, uncorr_sum_q);
      vote_q   <= clear_vote_i ? '0 : saturate(vote_q, SumW'(err_seen_q));
      if (clear_loc_i) loc_q <= '0;
      else if (!loc_q.found) loc_q <= pick_q;
    end
  end

  assign corr_o = corr_q;
  assign uncorr_o = uncorr_q;
  assign vote_o = vote_q;
  assign loc_o = {loc_q.found, (32 - 1 - KeyW)'(0), loc_q.key};

  `TSK_ASSERT_ELAB(a_loc_fits, KeyW == 23)
  `TSK_ASSERT(a_loc_kept, loc_q.found && !clear_loc_i |=> $stable(loc_q))
  `TSK_ASSERT(a_corr_saturates, &corr_q && !clear_corr_i |=> &corr_q)
  `TSK_ASSERT(a_uncorr_saturates, &uncorr_q && !clear_uncorr_i |=> &uncorr_q)
  `TSK_ASSERT(a_vote_saturates, &vote_q && !clear_vote_i |=> &vote_q)
  `TSK_ASSERT_KNOWN(a_upset_known, {upset_i, tmr_err_i})

endmodule
