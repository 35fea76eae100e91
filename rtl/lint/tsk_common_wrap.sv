// Common blocks at every RAM mapping, for lint and elaboration before the top exists
module tsk_common_wrap (
    input  logic        clk_i,
    input  logic        rst_ni,
    output logic        rst_no,
    input  logic        flop_req_i,
    input  logic        flop_we_i,
    input  logic [ 6:0] flop_addr_i,
    input  logic [12:0] flop_wdata_i,
    output logic [12:0] flop_rdata_o,
    input  logic        narrow_req_i,
    input  logic        narrow_we_i,
    input  logic [ 9:0] narrow_addr_i,
    input  logic [31:0] narrow_wdata_i,
    output logic [31:0] narrow_rdata_o,
    input  logic        deep_req_i,
    input  logic        deep_we_i,
    input  logic [12:0] deep_addr_i,
    input  logic [15:0] deep_wdata_i,
    output logic [15:0] deep_rdata_o,
    input  logic        dual_flop_we_i,
    input  logic [ 5:0] dual_flop_waddr_i,
    input  logic [23:0] dual_flop_wdata_i,
    input  logic        dual_flop_re_i,
    input  logic [ 5:0] dual_flop_raddr_i,
    output logic [23:0] dual_flop_rdata_o,
    input  logic        dual_macro_we_i,
    input  logic [ 7:0] dual_macro_waddr_i,
    input  logic [23:0] dual_macro_wdata_i,
    input  logic        dual_macro_re_i,
    input  logic [ 7:0] dual_macro_raddr_i,
    output logic [23:0] dual_macro_rdata_o,
    input  logic [15:0] code_data_i,
    output logic [21:0] code_o,
    input  logic [31:0] decode_i,
    output logic [25:0] decode_data_o,
    output logic        decode_single_o,
    output logic        decode_double_o,
    input  logic        tmr_we_i,
    input  logic [ 7:0] tmr_d_i,
    output logic [ 7:0] tmr_q_o,
    output logic        tmr_err_o
);

  tsk_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_no)
  );

  tsk_ram_sp #(
      .Words(128),
      .Width(13)
  ) u_flop (
      .clk_i  (clk_i),
      .req_i  (flop_req_i),
      .we_i   (flop_we_i),
      .addr_i (flop_addr_i),
      .wdata_i(flop_wdata_i),
      .rdata_o(flop_rdata_o)
  );

  tsk_ram_sp #(
      .Words(1024),
      .Width(32)
  ) u_narrow (
      .clk_i  (clk_i),
      .req_i  (narrow_req_i),
      .we_i   (narrow_we_i),
      .addr_i (narrow_addr_i),
      .wdata_i(narrow_wdata_i),
      .rdata_o(narrow_rdata_o)
  );

  tsk_ram_sp #(
      .Words(8192),
      .Width(16)
  ) u_deep (
      .clk_i  (clk_i),
      .req_i  (deep_req_i),
      .we_i   (deep_we_i),
      .addr_i (deep_addr_i),
      .wdata_i(deep_wdata_i),
      .rdata_o(deep_rdata_o)
  );

  tsk_ram_1r1w #(
      .Words(64),
      .Width(24)
  ) u_dual_flop (
      .clk_i  (clk_i),
      .we_i   (dual_flop_we_i),
      .waddr_i(dual_flop_waddr_i),
      .wdata_i(dual_flop_wdata_i),
      .re_i   (dual_flop_re_i),
      .raddr_i(dual_flop_raddr_i),
      .rdata_o(dual_flop_rdata_o)
  );

  tsk_ram_1r1w #(
      .Words(256),
      .Width(24)
  ) u_dual_macro (
      .clk_i  (clk_i),
      .we_i   (dual_macro_we_i),
      .waddr_i(dual_macro_waddr_i),
      .wdata_i(dual_macro_wdata_i),
      .re_i   (dual_macro_re_i),
      .raddr_i(dual_macro_raddr_i),
      .rdata_o(dual_macro_rdata_o)
  );

  tsk_secded_enc #(
      .DataW(16)
  ) u_encode (
      .data_i(code_data_i),
      .code_o(code_o)
  );

  tsk_secded_dec #(
      .DataW(26)
  ) u_decode (
      .code_i  (decode_i),
      .data_o  (decode_data_o),
      .single_o(decode_single_o),
      .double_o(decode_double_o)
  );

  tsk_tmr_reg #(
      .Width(8),
      .ResetValue(8'h5A)
  ) u_tmr (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .we_i  (tmr_we_i),
      .d_i   (tmr_d_i),
      .q_o   (tmr_q_o),
      .err_o (tmr_err_o)
  );

endmodule
