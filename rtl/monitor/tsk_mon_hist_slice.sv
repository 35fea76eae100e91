// Time histograms and servo counts of one slice
//
// Each unsaturated cell adds one to bin {local ring, time bin} of the bank named with it,
// through the same forwarding increment pipeline as the servo counts, and every word is stored
// as a code word. The caller owns the bank roles and the clear passes. The bank that is live
// first after reset may still hold old contents when its first cells arrive, so until a clear
// pass reaches it we treat every word of it not yet written as zero. The servo's per-channel
// counts sit beside the histograms in a RAM of their own.
module tsk_mon_hist_slice
  import tsk_pkg::*;
#(
    localparam int unsigned NumBanks = 3,
    localparam int unsigned BankW = 2,
    localparam int unsigned HistWords = 4 * HistBins,
    localparam int unsigned AddrW = $clog2(HistWords)
) (
    input logic clk_i,
    input logic rst_ni,

    input corr_cell_t             cell_i,
    input logic                   cell_mark_i,
    input logic       [BankW-1:0] cell_bank_i,
    input cfg_t       [      1:0] cfg_i,

    input logic [NumBanks-1:0]            clear_active_i,
    input logic [NumBanks-1:0][AddrW-1:0] clear_ptr_i,

    input  logic                 read_i,
    input  logic [    BankW-1:0] read_bank_i,
    input  logic [    AddrW-1:0] read_addr_i,
    output logic [HistCodeW-1:0] read_code_o,
    output logic                 read_zero_o,
    output logic                 read_port_busy_o,

    input  servo_filter_t    servo_filter_i,
    input  servo_count_req_t servo_count_i,
    output servo_count_t     servo_count_o,
    output logic             servo_count_bad_o,

    input mem_init_t mem_init_i,

    output logic                     hist_used_o,
    output logic [        BankW-1:0] hist_used_bank_o,
    output logic [        AddrW-1:0] hist_used_addr_o,
    output logic                     hist_used_single_o,
    output logic                     hist_used_double_o,
    output logic                     servo_used_o,
    output logic [ServoChannelW-1:0] servo_used_channel_o,
    output logic                     servo_used_single_o,
    output logic                     servo_used_double_o
);

  `include "tsk_assert.svh"

  localparam int unsigned FreshBank = 1;
  localparam int unsigned BinW = $clog2(HistBins);
  localparam int unsigned BiasW = TCorrW + 1;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [HistCodeW-1:0] code_t;

  // Bank selects, written out because three banks do not fill the index
  function automatic code_t bank_word(input logic [NumBanks-1:0][HistCodeW-1:0] words,
                                      input logic [BankW-1:0] bank);
    code_t word;
    word = '0;
    for (int b = 0; b < NumBanks; b++) if (bank == BankW'(b)) word = words[b];
    return word;
  endfunction

  // Bin of the cell
  logic cell_counts;
  logic [HistShiftW-1:0] shift;
  logic signed [BiasW-1:0] biased;
  logic [BinW-1:0] bin;

  assign cell_counts = cell_i.valid && !cell_i.sat;
  assign shift = cfg_i[cell_i.bank].hist_shift;

  always_comb begin
    biased = BiasW'(cell_i.tcorr >>> shift) + BiasW'(HistBins / 2);
    if (biased < 0) bin = '0;
    else if (biased > BiasW'(HistBins - 1)) bin = BinW'(HistBins - 1);
    else bin = biased[BinW-1:0];
  end

  // Increments
  typedef struct packed {
    logic [BankW-1:0] bank;
    addr_t addr;
  } key_t;

  key_t cell_key;
  logic inc_read;
  key_t inc_read_key;
  key_t inc_word_key;
  code_t inc_word;
  logic inc_fresh;
  logic inc_write;
  key_t inc_write_key;
  code_t inc_write_code;
  logic inc_used;
  logic inc_single;
  logic inc_double;
  logic [HistCountW-1:0] unused_inc_decoded;
  logic inc_busy;
  logic [NumBanks-1:0][HistCodeW-1:0] bank_rdata;
  logic [HistWords-1:0] fresh_q;

  assign cell_key  = '{bank: cell_bank_i, addr: {cell_i.tower[3:2], bin}};
  assign inc_word  = bank_word(bank_rdata, inc_word_key.bank);
  assign inc_fresh = inc_word_key.bank == BankW'(FreshBank) && fresh_q[inc_word_key.addr];

  tsk_mon_increment #(
      .KeyW  ($bits(key_t)),
      .Fields(1),
      .FieldW(HistCountW),
      .Freeze(1'b0)
  ) u_increment (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .inc_i           (cell_counts),
      .inc_key_i       (cell_key),
      .inc_field_i     (1'b0),
      .read_o          (inc_read),
      .read_key_o      (inc_read_key),
      .word_key_o      (inc_word_key),
      .word_i          (inc_word),
      .word_zero_i     (inc_fresh),
      .decoded_o       (unused_inc_decoded),
      .decoded_single_o(inc_single),
      .decoded_double_o(inc_double),
      .write_o         (inc_write),
      .write_key_o     (inc_write_key),
      .write_code_o    (inc_write_code),
      .write_used_o    (inc_used),
      .busy_o          (inc_busy)
  );

  assign hist_used_o = inc_used;
  assign hist_used_bank_o = inc_write_key.bank;
  assign hist_used_addr_o = inc_write_key.addr;
  assign hist_used_single_o = inc_single;
  assign hist_used_double_o = inc_double;

  // Words of the first live bank become real once written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q <= '1;
    end else begin
      if (inc_write && inc_write_key.bank == BankW'(FreshBank)) fresh_q[inc_write_key.addr] <= 1'b0;
      if (clear_active_i[FreshBank]) fresh_q[clear_ptr_i[FreshBank]] <= 1'b0;
    end
  end

  // Banks. A clear pass and memory initialization both write the zero code word, and
  // initialization runs only while no cell arrives, so it may take the port from a clear pass:
  // it writes every word itself.
  logic [NumBanks-1:0] bank_read;
  logic init;
  addr_t init_addr;

  assign init = mem_init_i.valid && 32'(mem_init_i.addr) < HistWords;
  assign init_addr = AddrW'(mem_init_i.addr);

  for (genvar b = 0; b < NumBanks; b++) begin : g_bank
    logic  bank_write;
    logic  lut_read;
    addr_t waddr;

    assign bank_write = inc_write && inc_write_key.bank == BankW'(b);
    assign bank_read[b] = inc_read && inc_read_key.bank == BankW'(b);
    assign lut_read = read_i && read_bank_i == BankW'(b);

    always_comb begin
      if (bank_write) waddr = inc_write_key.addr;
      else if (init) waddr = init_addr;
      else waddr = clear_ptr_i[b];
    end

    tsk_ram_1r1w #(
        .Words(HistWords),
        .Width(HistCodeW)
    ) u_bank (
        .clk_i  (clk_i),
        .we_i   (bank_write || clear_active_i[b] || init),
        .waddr_i(waddr),
        .wdata_i(bank_write ? inc_write_code : '0),
        .re_i   (bank_read[b] || lut_read),
        .raddr_i(bank_read[b] ? inc_read_key.addr : read_addr_i),
        .rdata_o(bank_rdata[b])
    );
  end

  always_comb begin
    read_port_busy_o = 1'b0;
    for (int b = 0; b < NumBanks; b++)
    if (read_bank_i == BankW'(b)) read_port_busy_o = bank_read[b];
  end

  // Snapshot reads, zero where no clear pass or cell has written yet. The code word goes to the
  // caller, which decodes the three words of a ring together.
  logic read_q;
  logic [BankW-1:0] read_bank_q;
  logic read_zero_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_bank_q <= '0;
      read_zero_q <= 1'b0;
    end else begin
      read_q <= read_i;
      read_bank_q <= read_bank_i;
      read_zero_q <= read_bank_i == BankW'(FreshBank) && fresh_q[read_addr_i];
      for (int b = 0; b < NumBanks; b++) begin
        if (read_bank_i == BankW'(b) && clear_active_i[b] && read_addr_i >= clear_ptr_i[b]) begin
          read_zero_q <= 1'b1;
        end
      end
    end
  end

  assign read_code_o = bank_word(bank_rdata, read_bank_q);
  assign read_zero_o = !read_q || read_zero_q;

  // Servo counts
  tsk_mon_servo_count u_servo_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cell_i        (cell_i),
      .cell_mark_i   (cell_mark_i),
      .filter_i      (servo_filter_i),
      .count_i       (servo_count_i),
      .count_o       (servo_count_o),
      .count_bad_o   (servo_count_bad_o),
      .mem_init_i    (mem_init_i),
      .used_o        (servo_used_o),
      .used_channel_o(servo_used_channel_o),
      .used_single_o (servo_used_single_o),
      .used_double_o (servo_used_double_o)
  );

  // Port sharing. Verilator takes the disable condition of an assertion for a synchronous use
  // of the reset, so that warning is off for the checks.
  // verilator lint_off SYNCASYNCNET
  `TSK_ASSERT(a_no_clear_live, inc_write |-> !clear_active_i[inc_write_key.bank])
  `TSK_ASSERT(a_read_port_free, read_i |-> !bank_read[read_bank_i])
  `TSK_ASSERT(a_init_idle, mem_init_i.valid |-> !inc_busy && !cell_counts && !read_i)
  `TSK_ASSERT(a_bank_range, cell_counts |-> cell_bank_i < BankW'(NumBanks))
  // verilator lint_on SYNCASYNCNET

endmodule
