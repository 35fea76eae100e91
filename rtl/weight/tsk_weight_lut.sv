// LUT bus agent for the weight table copies
//
// Every slice holds the whole table, so a write waits for a cycle in which no slice reads
// (busy_i looks one cycle ahead) and goes to all of them as the code word of the field, twice
// for both banks. A read waits for slice 0 only and comes back from the slice's decode
// register with the ack three cycles after the access, with err and zero data when the word
// is uncorrectable.
module tsk_weight_lut
  import tsk_pkg::*;
#(
    localparam int unsigned LocalIndexW = $clog2(WeightEntries)
) (
    input logic clk_i,
    input logic rst_ni,

    input  lut_req_t                 req_i,
    output lut_rsp_t                 rsp_o,
    input  logic     [NumSlices-1:0] busy_i,

    output logic [  NumSlices-1:0] en_o,
    output logic                   we_o,
    output logic                   bank_o,
    output logic [LocalIndexW-1:0] index_o,
    output logic [WeightCodeW-1:0] code_o,
    input  logic [    WeightW-1:0] rdata_i,
    input  logic                   rdata_bad_i
);

  `include "tsk_assert.svh"

  localparam int unsigned MaxWait = 32;

  // Request
  logic own_id;
  logic hit;
  logic [NumSlices-1:0] target;

  assign own_id = req_i.id == LutWeight;
  assign hit = 32'(req_i.index) < WeightEntries;
  assign target = !hit ? '0 : req_i.write ? '1 : NumSlices'(1);

  // Access decision, one cycle ahead of the RAM cycle
  logic served_q;
  logic second_q;
  logic pending;
  logic both;
  logic last;
  logic go;

  assign pending = req_i.valid && own_id && !served_q;
  assign both = req_i.write && (req_i.bank == BankSelBoth);
  assign last = !both || second_q;
  assign go = pending && !(|(target & busy_i));

  logic go_q;
  logic last_q;
  logic done_q;
  logic decoded_q;
  lut_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      served_q <= 1'b0;
      second_q <= 1'b0;
      go_q <= 1'b0;
      last_q <= 1'b0;
      done_q <= 1'b0;
      decoded_q <= 1'b0;
    end else begin
      go_q <= go;
      last_q <= last;
      done_q <= go_q && last_q;
      decoded_q <= done_q;
      if (go) second_q <= !last;
      if (go && last) served_q <= 1'b1;
      else if (rsp_q.ack) served_q <= 1'b0;
    end
  end

  logic [NumSlices-1:0] mask_q;
  logic we_q;
  logic bank_q;
  logic [LocalIndexW-1:0] index_q;
  logic [WeightCodeW-1:0] code_q;
  logic [WeightCodeW-1:0] code;

  tsk_secded_enc #(
      .DataW(WeightW)
  ) u_enc (
      .data_i(req_i.wdata[WeightW-1:0]),
      .code_o(code)
  );

  always_ff @(posedge clk_i) begin
    if (go) begin
      mask_q <= target;
      we_q <= req_i.write;
      bank_q <= second_q || (req_i.bank == BankSel1);
      index_q <= req_i.index[LocalIndexW-1:0];
      code_q <= code;
    end
  end

  assign en_o = go_q ? mask_q : '0;
  assign we_o = we_q;
  assign bank_o = bank_q;
  assign index_o = index_q;
  assign code_o = code_q;

  // Response, read data from slice 0 unless the index was out of range
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.ack   <= decoded_q;
      rsp_q.err   <= decoded_q && !we_q && mask_q[0] && rdata_bad_i;
      rsp_q.rdata <= (decoded_q && !we_q && mask_q[0] && !rdata_bad_i) ? 32'(rdata_i) : '0;
    end
  end

  assign rsp_o = rsp_q;

  `TSK_ASSERT(a_req_held, req_i.valid && own_id && !rsp_q.ack |=> req_i.valid && $stable(req_i))
  `TSK_ASSERT(a_req_drop, rsp_q.ack |=> !req_i.valid)
  `TSK_ASSERT(a_ack_own, rsp_q.ack |-> req_i.valid && own_id)
  `TSK_ASSERT(a_ack_pulse, rsp_q.ack |=> !rsp_q.ack)
  `TSK_ASSERT(a_ack_time, req_i.valid && own_id |-> ##[0:MaxWait] rsp_q.ack)
  `TSK_COVER(c_read_bad, rsp_q.err)
  `TSK_ASSERT(a_bank_legal,
              req_i.valid && own_id |-> req_i.bank inside {BankSel0, BankSel1, BankSelBoth})

endmodule
