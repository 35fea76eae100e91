// Jet finder with its map store and the mutated store side by side
module tsk_mutant_jetfind_prev
  import tsk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic             start_i,
    input et_rows_t         et_rows_i,
    input ctx_t             et_ctx_i,
    input cfg_t       [1:0] cfg_i,
    input shape_cfg_t [1:0] shape_cfg_i,
    input et_rows_t         store_rows_i
);

  localparam logic [2:0] LastGroup = 3'(NumRowGroups - 1);

  // Reset in the first cycle, and free afterwards
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q) assume (!rst_ni);
  end

  // A crossing is groups 0 to 7 in consecutive cycles, and the next one may start in any cycle
  // after group 7. This covers every stream the receiver sends, which leaves at least three idle
  // cycles between crossings.
  logic et_valid;
  logic [2:0] et_group;
  logic et_more;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      et_valid <= 1'b0;
      et_group <= '0;
    end else if (et_more) begin
      et_valid <= 1'b1;
      et_group <= et_group + 3'd1;
    end else begin
      et_valid <= start_i;
      et_group <= '0;
    end
  end

  assign et_more = et_valid && et_group != LastGroup;

  // Jet finder
  logic cand_valid;
  logic [2:0] cand_group;
  cand_t [SlotsPerGroup-1:0] cand;
  ctx_t cand_ctx;

  tsk_jetfind u_jetfind (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .et_valid_i  (et_valid),
      .et_group_i  (et_group),
      .et_rows_i   (et_rows_i),
      .et_ctx_i    (et_ctx_i),
      .cfg_i       (cfg_i),
      .shape_cfg_i (shape_cfg_i),
      .cand_valid_o(cand_valid),
      .cand_group_o(cand_group),
      .cand_o      (cand),
      .cand_ctx_o  (cand_ctx)
  );

  // Both stores take the jet finder's beats and contexts. Their rows are free, since the used
  // bits never depend on them.
  et_rows_t gold_rows;
  et_rows_t mutant_rows;
  logic [1:0] gold_used;
  logic [1:0] mutant_used;

  tsk_jetfind_store u_gold (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (u_jetfind.beat_in),
      .ctx_i      (u_jetfind.ctx_q),
      .et_rows_i  (store_rows_i),
      .prev_rows_o(gold_rows),
      .prev_used_o(gold_used)
  );

  tsk_jetfind_store_mutant u_mutant (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .beat_i     (u_jetfind.beat_in),
      .ctx_i      (u_jetfind.ctx_q),
      .et_rows_i  (store_rows_i),
      .prev_rows_o(mutant_rows),
      .prev_used_o(mutant_used)
  );

  // The used bits are read in two places only: by the map read in every cycle, and by the
  // candidates' context, which counts only with a valid candidate beat
  logic out_entry;

  assign out_entry = u_jetfind.out_beat.entry;

  always_comb begin
    assert (u_mutant.read_used == u_gold.read_used);
    if (cand_valid) assert (mutant_used[out_entry] == gold_used[out_entry]);
  end

  // Beat positions and tags, alike in both stores
  always_comb begin
    assert (u_mutant.valid_q == u_gold.valid_q);
    assert (u_mutant.group_q == u_gold.group_q);
    assert (u_mutant.entry_q == u_gold.entry_q);
    assert (u_mutant.tag_valid_q == u_gold.tag_valid_q);
    assert (u_mutant.tag_seq_q == u_gold.tag_seq_q);
  end

endmodule
