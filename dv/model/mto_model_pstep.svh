// Pending step of a commit

// Fields of one bank that the pending step depends on
typedef struct {
  int          ref_port;
  logic        cand_en;
  int          cand_port;
  logic [31:0] rx_lat[8];
  logic [31:0] tx_lat[8];
  logic [31:0] asym[8];
  logic [79:0] master_id;
  logic [79:0] cand_master_id;
} pstep_bank_t;

typedef struct {
  logic               valid;
  logic signed [63:0] add;
  logic               handover;
  logic               qualified;
  wide_t              s;
} pstep_t;

// Amount of a commit from the old active bank and the bank being applied, in 2^-32 ns
function automatic pstep_t pstep_form(pstep_bank_t old_bank, pstep_bank_t new_bank,
                                      logic signed [63:0] cand_ofs, logic signed [63:0] ref_ofs,
                                      logic cand_valid, logic ref_valid,
                                      logic new_ph_ok = 1'b1);
  pstep_t p;
  int r;
  wide_t d_rx, d_tx, d_a, amount;
  p = '{default: 0};
  r = new_bank.ref_port & 7;

  // Move of the measured offset of port r
  d_rx = wide_t'(new_bank.rx_lat[r]) - wide_t'(old_bank.rx_lat[r]);
  d_tx = wide_t'(new_bank.tx_lat[r]) - wide_t'(old_bank.tx_lat[r]);
  d_a = wide_t'($signed(new_bank.asym[r])) - wide_t'($signed(old_bank.asym[r]));
  p.s = ((d_tx - d_rx) >>> 1) - d_a;

  // Qualify a switchover against the old bank and the channel status
  p.qualified = old_bank.cand_en && old_bank.cand_port == new_bank.ref_port &&
      new_bank.master_id == old_bank.cand_master_id && new_ph_ok && cand_valid && ref_valid;
  if (new_bank.ref_port == old_bank.ref_port) amount = -p.s;
  else if (p.qualified) amount = -(p.s + wide_t'(cand_ofs) - wide_t'(ref_ofs));
  else amount = 0;

  // Saturate, because offsets near the 64-bit limits can overflow the shifted sum
  amount = sat(amount <<< 16, 64);
  p.add = amount[63:0];
  p.valid = (amount != 0);
  p.handover = (new_bank.ref_port != old_bank.ref_port) && p.qualified;
  return p;
endfunction
