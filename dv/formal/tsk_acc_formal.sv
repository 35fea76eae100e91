// Tower accumulator copies of one lane bank, against the sequential sums of one tower
module tsk_acc_formal
  import tsk_pkg::*;
#(
    parameter int unsigned Tower = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic cell_valid_i,
    input logic [TowerIdxW-1:0] cell_tower_i,
    input tower_mom_t cell_delta_i
);

  localparam int unsigned LastSlot = CyclesPerCrossing - 1;
  localparam logic [4:0] AgeMax = 5'd31;

  // Crossing schedule: starts at least one crossing apart with any gap, parity alternating as
  // the sequence number counts launches, cells in slots 0 to 9 only with their crossing's parity
  logic [4:0] slot_q;
  logic [4:0] slot;
  logic parity_q;
  logic parity;

  assign slot   = start_i ? '0 : slot_q;
  assign parity = start_i ? !parity_q : parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) parity_q <= 1'b1;
    else parity_q <= parity;
  end

  tsk_formal_counter #(
      .Width     (5),
      .ResetValue(AgeMax),
      .LoadValue (5'd1),
      .Limit     (AgeMax)
  ) u_slot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (start_i),
      .count_o(slot_q)
  );

  tower_mom_t [1:0][TowersPerLane-1:0] mom;
  logic [1:0][TowersPerLane-1:0] touched;
  logic write;
  logic write_copy;

  tsk_acc_lane u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cell_valid_i(cell_valid_i),
      .cell_tower_i(cell_tower_i),
      .cell_copy_i (parity),
      .cell_delta_i(cell_delta_i),
      .clear_i     (start_i),
      .clear_copy_i(!parity_q),
      .mom_o       (mom),
      .touched_o   (touched),
      .write_o     (write),
      .write_copy_o(write_copy)
  );

  // Reset in the first cycle only
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;

  always_comb begin
    if (!started_q)
      assume (!rst_ni);
      else assume (rst_ni);
  end

  always_comb begin
    if (!rst_ni) assume (!start_i && !cell_valid_i);
    if (slot_q < 5'(CyclesPerCrossing)) assume (!start_i);
    if (cell_valid_i) assume (slot < 5'(CellSlots));
  end

  // Sequential reference: the watched tower's sums over the cells of each copy's last crossing
  tower_mom_t [1:0] ref_q;
  tower_mom_t ref_base;

  assign ref_base = (start_i && parity != parity_q) ? '0 : ref_q[parity];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ref_q <= '0;
    end else begin
      if (start_i) ref_q[!parity_q] <= '0;
      if (cell_valid_i && cell_tower_i == TowerIdxW'(Tower)) begin
        ref_q[parity] <= '{
            s0: ref_base.s0 + cell_delta_i.s0,
            s1: ref_base.s1 + cell_delta_i.s1,
            s2: ref_base.s2 + cell_delta_i.s2,
            e: ref_base.e + cell_delta_i.e,
            e_timed: ref_base.e_timed + cell_delta_i.e_timed
        };
      end
    end
  end

  // Readout: a select flop takes a tower's touched bit in one cycle and the data stage reads
  // the sum in the next, so the read-out sees the sum where the touched bit was set a cycle
  // earlier and zero otherwise
  logic [1:0] touched_prev_q;

  always_ff @(posedge clk_i) touched_prev_q <= {touched[1][Tower], touched[0][Tower]};

  function automatic tower_mom_t seen(input logic copy);
    return touched_prev_q[copy] ? mom[copy][Tower] : '0;
  endfunction

  // The tower as the next read finds it: the sum in the write stage, or what is stored
  function automatic tower_mom_t current(input logic copy);
    if (u_dut.hit[copy][Tower]) return u_dut.write_sum_q;
    return u_dut.touched_q[copy][Tower] ? mom[copy][Tower] : '0;
  endfunction

  // The crossing that ended last is read out from the cycle after its slot 10 for nine
  // cycles: the eight selects from the first cycle, and the eight data reads from the second
  logic [4:0] read_age_q;
  logic read_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) read_parity_q <= 1'b0;
    else if (slot == 5'(LastSlot)) read_parity_q <= parity;
  end

  tsk_formal_counter #(
      .Width     (5),
      .ResetValue(AgeMax),
      .LoadValue (5'd1),
      .Limit     (AgeMax)
  ) u_read_age (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .load_i (slot == 5'(LastSlot)),
      .count_o(read_age_q)
  );

  always_comb begin
    if (rst_ni) begin
      if (read_age_q >= 5'd2 && read_age_q <= 5'(NumRowGroups + 1)) begin
        assert (seen(read_parity_q) == ref_q[read_parity_q]);
        assert (!(write && write_copy == read_parity_q));
      end
    end
  end

  // The lane against the reference. These make the proof inductive.
  always_comb begin
    if (rst_ni) begin
      if (read_age_q <= 5'(LastSlot)) begin
        if (slot_q <= 5'(LastSlot))
          assert (read_parity_q != parity_q);
          else assert (slot_q == read_age_q + 5'(LastSlot) && read_parity_q == parity_q);
      end
      if (u_dut.valid_q)
        assert (slot_q >= 5'd1 && slot_q <= 5'(LastSlot) && u_dut.copy_q == parity_q);
      if (u_dut.write_valid_q)
        assert (slot_q >= 5'd2 && slot_q <= 5'(CyclesPerCrossing) && u_dut.write_copy_q == parity_q);
      assert (u_dut.forward_q == '0 || u_dut.forward_q == '1);
      if (u_dut.forward_q[0])
        assert (u_dut.valid_q && u_dut.write_valid_q && u_dut.write_tower_q == u_dut.tower_q);
      assert (u_dut.last_q == u_dut.write_sum_q);
      if (read_age_q >= 5'd2 && read_age_q <= 5'(NumRowGroups + 1))
        assert (touched_prev_q[read_parity_q] == u_dut.touched_q[read_parity_q][Tower]);
      for (int copy = 0; copy < 2; copy++) begin
        if (u_dut.valid_q && u_dut.copy_q == copy[0] && u_dut.tower_q == TowerIdxW'(Tower)) begin
          assert (u_dut.base == current(copy[0]));
          assert (ref_q[copy].s0 == current(copy[0]).s0 + u_dut.delta_q.s0);
          assert (ref_q[copy].s1 == current(copy[0]).s1 + u_dut.delta_q.s1);
          assert (ref_q[copy].s2 == current(copy[0]).s2 + u_dut.delta_q.s2);
          assert (ref_q[copy].e == current(copy[0]).e + u_dut.delta_q.e);
          assert (ref_q[copy].e_timed == current(copy[0]).e_timed + u_dut.delta_q.e_timed);
        end else begin
          assert (ref_q[copy] == current(copy[0]));
        end
      end
    end
  end

endmodule
