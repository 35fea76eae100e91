// Both banks of the physics parameters, the servo parameters and the shape parameters, each bank
// held in three copies
module tsk_ctrl_cfg
  import tsk_pkg::*;
  import tsk_ctrl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input reg_write_t write_i,
    output cfg_t [1:0] cfg_o,
    output servo_cfg_t [1:0] servo_cfg_o,
    output shape_cfg_t [1:0] shape_cfg_o,

    input reg_sel_t read_sel_i,
    input logic [EdgeW-1:0] read_edge_i,
    input logic read_bank_i,
    output logic [31:0] read_data_o,

    output logic tmr_err_o
);

  `include "tsk_assert.svh"

  localparam int unsigned DefaultTMax = 4096;
  localparam int unsigned DefaultServoWin = 64;

  // Orbits, window, energy, step, dead band and minimum count. The formatter does not take the
  // field name min on the left of an assignment, so the reset value is given in field order.
  localparam servo_cfg_t ServoCfgReset = '{
      ServoOrbitsW'(1),
      ServoWinW'(DefaultServoWin),
      ServoEMinW'(0),
      ServoStepW'(1),
      ServoDeadW'(0),
      ServoMinW'(1)
  };

  localparam shape_cfg_t ShapeCfgReset = '{
      tau_core: TauCoreW'(TauCoreReset),
      narrow_frac: '0,
      tau_et_min: TauEtMinW'(TauEtMinReset)
  };

  cfg_t [1:0] cfg_q;
  cfg_t [1:0] cfg_d;
  servo_cfg_t [1:0] servo_cfg_q;
  servo_cfg_t [1:0] servo_cfg_d;
  shape_cfg_t [1:0] shape_cfg_q;
  shape_cfg_t [1:0] shape_cfg_d;

  logic unused_data;
  assign unused_data = ^write_i.data[31:JetEtW];

  // Only the banked registers are read here
  logic unused_sel;
  assign unused_sel = ^{read_sel_i[NumRegs-1:RegEtEdge+1], read_sel_i[RegWindow-1:0]};

  function automatic cfg_t write_field(input cfg_t cfg, input reg_e regsel,
                                       input logic [EdgeW-1:0] edge_index,
                                       input logic [JetEtW-1:0] data);
    cfg_t result;
    result = cfg;
    case (regsel)
      RegWindow: result.window = win_e'(data[1:0]);
      RegSeedThr: result.seed_thr = data[TowerEtW-1:0];
      RegPuEn: result.pu_en = data[0];
      RegT0: result.t0 = data[T0W-1:0];
      RegEMin: result.e_min = data[CellEW-1:0];
      RegTMax: result.t_max = data[TCorrW-1:0];
      RegFracMin: result.frac_min = data[FracW-1:0];
      RegHistShift: result.hist_shift = data[HistShiftW-1:0];
      RegVtxTimeEn: result.vtx_time_en = data[0];
      RegVtxTOffset: result.vtx_t_offset = data[T0W-1:0];
      RegOotEn: result.oot_en = data[0];
      RegOotThr: result.oot_thr = data[JetEtW-1:0];
      RegOotFrac: result.oot_frac = data[OotFracW-1:0];
      RegZEdge: begin
        for (int i = 0; i < NumZEdges; i++)
        if (edge_index == EdgeW'(i)) result.z_edge[i] = data[ZW-1:0];
      end
      RegEtEdge: begin
        for (int i = 0; i < NumEtEdges; i++) begin
          if (edge_index == EdgeW'(i)) result.et_edge[i] = data[JetEtW-1:0];
        end
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic servo_cfg_t write_servo_field(input servo_cfg_t cfg, input reg_e regsel,
                                                   input logic [ServoMinW-1:0] data);
    servo_cfg_t result;
    result = cfg;
    case (regsel)
      RegServoOrbits: result.orbits = data[ServoOrbitsW-1:0];
      RegServoWin: result.win = data[ServoWinW-1:0];
      RegServoEMin: result.emin = data[ServoEMinW-1:0];
      RegServoStep: result.step = data[ServoStepW-1:0];
      RegServoDead: result.dead = data[ServoDeadW-1:0];
      RegServoMin: result.min_count = data[ServoMinW-1:0];
      default: ;
    endcase
    return result;
  endfunction

  function automatic shape_cfg_t write_shape_field(input shape_cfg_t cfg, input reg_e regsel,
                                                   input logic [TauEtMinW-1:0] data);
    shape_cfg_t result;
    result = cfg;
    case (regsel)
      RegTauCore: result.tau_core = data[TauCoreW-1:0];
      RegNarrowFrac: result.narrow_frac = data[NarrowFracW-1:0];
      RegTauEtMin: result.tau_et_min = data[TauEtMinW-1:0];
      default: ;
    endcase
    return result;
  endfunction

  // Write to one bank or both
  always_comb begin
    cfg_d = cfg_q;
    servo_cfg_d = servo_cfg_q;
    shape_cfg_d = shape_cfg_q;
    if (write_i.valid) begin
      for (int bank = 0; bank < 2; bank++) begin
        if (write_i.bank == BankSelBoth || 32'(write_i.bank) == bank) begin
          cfg_d[bank] = write_field(cfg_q[bank], write_i.regsel, write_i.edge_index,
                                    write_i.data[JetEtW-1:0]);
          servo_cfg_d[bank] =
              write_servo_field(servo_cfg_q[bank], write_i.regsel, write_i.data[ServoMinW-1:0]);
          shape_cfg_d[bank] =
              write_shape_field(shape_cfg_q[bank], write_i.regsel, write_i.data[TauEtMinW-1:0]);
        end
      end
    end
  end

  localparam bank_cfg_t BankReset = '{
      cfg: '{window: Win3, t_max: TCorrW'(DefaultTMax), default: '0},
      servo: ServoCfgReset,
      shape: ShapeCfgReset
  };

  logic [1:0] bank_err;

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    bank_cfg_t bank_q, bank_d;

    assign bank_d = '{cfg: cfg_d[bank], servo: servo_cfg_d[bank], shape: shape_cfg_d[bank]};

    tsk_tmr_reg #(
        .Width     ($bits(bank_cfg_t)),
        .ResetValue(BankReset)
    ) u_bank (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .we_i  (write_i.valid),
        .d_i   (bank_d),
        .q_o   (bank_q),
        .err_o (bank_err[bank])
    );

    assign cfg_q[bank] = bank_q.cfg;
    assign servo_cfg_q[bank] = bank_q.servo;
    assign shape_cfg_q[bank] = bank_q.shape;
  end

  assign tmr_err_o = |bank_err;

  assign cfg_o = cfg_q;
  assign servo_cfg_o = servo_cfg_q;
  assign shape_cfg_o = shape_cfg_q;

  // Read of the shadow bank
  cfg_t shadow;
  servo_cfg_t servo_shadow;
  shape_cfg_t shape_shadow;

  assign shadow = cfg_q[read_bank_i];
  assign servo_shadow = servo_cfg_q[read_bank_i];
  assign shape_shadow = shape_cfg_q[read_bank_i];

  // Edge registers by comparison, so no index can pass the 15 edges
  logic [ZW-1:0] z_edge;
  logic [JetEtW-1:0] et_edge;

  always_comb begin
    z_edge  = '0;
    et_edge = '0;
    for (int i = 0; i < NumZEdges; i++) if (read_edge_i == EdgeW'(i)) z_edge = shadow.z_edge[i];
    for (int i = 0; i < NumEtEdges; i++) if (read_edge_i == EdgeW'(i)) et_edge = shadow.et_edge[i];
  end

  always_comb begin
    read_data_o = '0;
    if (read_sel_i[RegWindow]) read_data_o |= 32'(shadow.window);
    if (read_sel_i[RegSeedThr]) read_data_o |= 32'(shadow.seed_thr);
    if (read_sel_i[RegPuEn]) read_data_o |= 32'(shadow.pu_en);
    if (read_sel_i[RegT0]) read_data_o |= 32'($unsigned(shadow.t0));
    if (read_sel_i[RegEMin]) read_data_o |= 32'(shadow.e_min);
    if (read_sel_i[RegTMax]) read_data_o |= 32'(shadow.t_max);
    if (read_sel_i[RegFracMin]) read_data_o |= 32'(shadow.frac_min);
    if (read_sel_i[RegHistShift]) read_data_o |= 32'(shadow.hist_shift);
    if (read_sel_i[RegVtxTimeEn]) read_data_o |= 32'(shadow.vtx_time_en);
    if (read_sel_i[RegVtxTOffset]) read_data_o |= 32'($unsigned(shadow.vtx_t_offset));
    if (read_sel_i[RegOotEn]) read_data_o |= 32'(shadow.oot_en);
    if (read_sel_i[RegOotThr]) read_data_o |= 32'(shadow.oot_thr);
    if (read_sel_i[RegOotFrac]) read_data_o |= 32'(shadow.oot_frac);
    if (read_sel_i[RegTauCore]) read_data_o |= 32'(shape_shadow.tau_core);
    if (read_sel_i[RegNarrowFrac]) read_data_o |= 32'(shape_shadow.narrow_frac);
    if (read_sel_i[RegTauEtMin]) read_data_o |= 32'(shape_shadow.tau_et_min);
    if (read_sel_i[RegServoOrbits]) read_data_o |= 32'(servo_shadow.orbits);
    if (read_sel_i[RegServoWin]) read_data_o |= 32'(servo_shadow.win);
    if (read_sel_i[RegServoEMin]) read_data_o |= 32'(servo_shadow.emin);
    if (read_sel_i[RegServoStep]) read_data_o |= 32'(servo_shadow.step);
    if (read_sel_i[RegServoDead]) read_data_o |= 32'(servo_shadow.dead);
    if (read_sel_i[RegServoMin]) read_data_o |= 32'(servo_shadow.min_count);
    if (read_sel_i[RegZEdge]) read_data_o |= 32'(z_edge);
    if (read_sel_i[RegEtEdge]) read_data_o |= 32'(et_edge);
  end

  `TSK_ASSERT_NEVER(
      a_frac_range,
      cfg_q[0].frac_min > FracW'(MaxFracMin) || cfg_q[1].frac_min > FracW'(MaxFracMin))
  `TSK_ASSERT_KNOWN(a_cfg_known, cfg_o)
  `TSK_ASSERT_KNOWN(a_servo_cfg_known, servo_cfg_o)
  `TSK_ASSERT_KNOWN(a_shape_cfg_known, shape_cfg_o)

  // Values that the write checks refuse never reach a bank
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank_range
    `TSK_ASSERT_NEVER(a_servo_range,
                      servo_cfg_q[bank].orbits == '0 ||
                      servo_cfg_q[bank].orbits > ServoOrbitsW'(MaxServoOrbits) ||
                      servo_cfg_q[bank].win == '0 || servo_cfg_q[bank].step == '0)
    `TSK_ASSERT_NEVER(a_narrow_frac_range,
                      shape_cfg_q[bank].narrow_frac > NarrowFracW'(MaxNarrowFrac))
  end

`ifndef SYNTHESIS
  logic edge_write;

  assign edge_write = write_i.valid && (write_i.regsel == RegZEdge || write_i.regsel == RegEtEdge);

  `TSK_ASSERT(a_edge_range, edge_write |-> write_i.edge_index < EdgeW'(NumZEdges))

  // A write leaves the other bank alone, and the veto and shape parameters move only with their
  // own writes
  logic [1:0] bank_written;
  logic [1:0] shape_written;
  logic [2:0] oot_written;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_written[bank] = write_i.valid &&
          (write_i.bank == BankSelBoth || 32'(write_i.bank) == bank);
      shape_written[bank] = bank_written[bank] &&
          write_i.regsel inside {RegTauCore, RegNarrowFrac, RegTauEtMin};
    end
    oot_written[0] = write_i.valid && write_i.regsel == RegOotEn;
    oot_written[1] = write_i.valid && write_i.regsel == RegOotThr;
    oot_written[2] = write_i.valid && write_i.regsel == RegOotFrac;
  end

  `TSK_ASSERT(a_bank0_kept, !bank_written[0] |=> $stable(cfg_q[0]) && $stable(servo_cfg_q[0]))
  `TSK_ASSERT(a_bank1_kept, !bank_written[1] |=> $stable(cfg_q[1]) && $stable(servo_cfg_q[1]))
  `TSK_ASSERT(a_oot_en_kept, !oot_written[0] |=> $stable({cfg_q[0].oot_en, cfg_q[1].oot_en}))
  `TSK_ASSERT(a_oot_thr_kept, !oot_written[1] |=> $stable({cfg_q[0].oot_thr, cfg_q[1].oot_thr}))
  `TSK_ASSERT(a_oot_frac_kept, !oot_written[2] |=> $stable({cfg_q[0].oot_frac, cfg_q[1].oot_frac}))

  // Each shape bank moves only with a shape write to it, and holds its reset values until the
  // first one
  logic [1:0] shape_touched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) shape_touched_q <= '0;
    else shape_touched_q <= shape_touched_q | shape_written;
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_shape_reset
    `TSK_ASSERT(a_shape_kept, !shape_written[bank] |=> $stable(shape_cfg_q[bank]))
    `TSK_ASSERT(a_shape_reset, !shape_touched_q[bank] |-> shape_cfg_q[bank] == ShapeCfgReset)
  end
`endif

endmodule
