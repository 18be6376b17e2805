// Marettimo-PTP register address decode

`include "mto_defs.vh"
`include "mto_regmap.vh"

module mto_regs_decode #(
    parameter NUM_PORTS     = 4,
    parameter DDMTD_LOG2N   = 14,
    parameter TS_FIFO_DEPTH = 16
) (
    input wire        s_apb_pwrite,
    input wire [11:0] s_apb_paddr,
    // Only the command bits are read
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [31:0] s_apb_pwdata,
    input wire [ 3:0] s_apb_pstrb,
    /* verilator lint_on UNUSEDSIGNAL */

    input wire                                      pending,
    input wire                                      refused,
    input wire                                      applied,
    input wire [                               7:0] field,
    input wire [                              31:0] generation,
    input wire [                    `MTO_SEC_W-1:0] snap_sec,
    input wire [                     `MTO_NS_W-1:0] snap_ns,
    input wire [                              31:0] snap_frac,
    input wire [           32*`MTO_RM_SH_WORDS-1:0] shadow,
    input wire [32*`MTO_RM_PSH_WORDS*NUM_PORTS-1:0] port_shadow,

    input wire [31:0] irq_status,
    input wire [31:0] irq_enable,
    input wire [31:0] irq_raw,
    input wire [31:0] irq_fifo_status,
    input wire [31:0] irq_fifo_enable,
    input wire [31:0] irq_fifo_raw,

    input wire [                      2:0] sts_servo_state,
    input wire                             sts_locked,
    input wire                             sts_aligned,
    input wire                             sts_ofs_big,
    input wire                             sts_ref_ok,
    input wire [           `MTO_FFW_W-1:0] sts_ffw,
    input wire [          `MTO_TRIM_W-1:0] sts_trim,
    input wire [           `MTO_OFS_W-1:0] sts_ofs,
    input wire [                     31:0] sts_mpd,
    input wire [                     31:0] sts_phase_err,
    input wire [                     31:0] sts_residue,
    input wire [                     31:0] sts_big_sec,
    input wire [                     31:0] sts_big_ns,
    input wire                             sts_cand_valid,
    input wire [           `MTO_OFS_W-1:0] sts_cand_ofs,
    input wire [                     31:0] sts_cand_mpd,
    input wire [          `MTO_PEND_W-1:0] pstep_rem,
    input wire [            NUM_PORTS-1:0] sts_link,
    input wire [            NUM_PORTS-1:0] sts_ph_ok,
    input wire [            NUM_PORTS-1:0] sts_in_range,
    input wire [            NUM_PORTS-1:0] sts_stopped,
    input wire [`MTO_FDET_W*NUM_PORTS-1:0] sts_fdet,

    output wire        cnt_exch,
    output wire        cnt_cand,
    output wire [ 2:0] cnt_port,
    output wire [ 3:0] cnt_index,
    input  wire [31:0] cnt_word,
    input  wire [ 7:0] cand_count,

    input wire [ `MTO_HREC_W*NUM_PORTS-1:0] rx_fifo_data,
    input wire [`MTO_LEVEL_W*NUM_PORTS-1:0] rx_fifo_level,
    input wire [ `MTO_HREC_W*NUM_PORTS-1:0] tx_fifo_data,
    input wire [`MTO_LEVEL_W*NUM_PORTS-1:0] tx_fifo_level,

    output wire [                           31:0] read_data,
    output wire                                   error,
    output wire                                   shadow_hit,
    output wire                                   commit_req,
    output wire                                   capture,
    output wire [           `MTO_RM_SH_WORDS-1:0] shadow_sel,
    output wire [`MTO_RM_PSH_WORDS*NUM_PORTS-1:0] port_shadow_sel,
    output wire [                  NUM_PORTS-1:0] rx_pop,
    output wire [                  NUM_PORTS-1:0] tx_pop,
    output wire [              `MTO_IRQ_SELS-1:0] irq_sel
);

  localparam P = NUM_PORTS;
  localparam MAX_PORTS = 8;
  localparam LEVEL_W = `MTO_LEVEL_W;

  localparam SH_WORDS = `MTO_RM_SH_WORDS;
  localparam PSH_WORDS = `MTO_RM_PSH_WORDS;
  localparam PSH_W = 32 * PSH_WORDS;

  // Address regions. Every block base is aligned to the block size, so the
  // low address bits index inside a block.
  localparam [3:0] PORTS = NUM_PORTS[3:0];
  localparam [11:0] SH_BASE = `MTO_RM_SH_BASE;
  localparam [11:0] SH_END = `MTO_RM_SH_BASE + 12'd4 * SH_WORDS[7:0];
  localparam [11:0] PSH_BASE = `MTO_RM_PSH_BASE;
  localparam [11:0] PSH_END = `MTO_RM_PSH_BASE + `MTO_RM_RX_LAT_PSTRIDE * PORTS;
  localparam [11:0] PSTS_BASE = `MTO_RM_PORT_STS;
  localparam [11:0] PSTS_END = `MTO_RM_PORT_STS + `MTO_RM_PORT_STS_PSTRIDE * PORTS;
  localparam [11:0] FDET_BASE = `MTO_RM_FDET;
  localparam [11:0] FDET_END = `MTO_RM_FDET + `MTO_RM_FDET_PSTRIDE * PORTS;
  localparam [11:0] CNT_BASE = `MTO_RM_CNT;
  localparam [11:0] CNT_END = `MTO_RM_CNT + `MTO_RM_CNT_PSTRIDE * PORTS;
  localparam [11:0] XCNT_BASE = `MTO_RM_XCNT;
  localparam [11:0] XCNT_END = `MTO_RM_XCNT + `MTO_RM_XCNT_KSTRIDE * `MTO_RM_XCNT_KCOUNT;
  localparam [11:0] CXCNT_BASE = `MTO_RM_CXCNT;
  localparam [11:0] CXCNT_END = `MTO_RM_CXCNT + `MTO_RM_CXCNT_KSTRIDE * `MTO_RM_CXCNT_KCOUNT;
  localparam [11:0] REC_BASE = `MTO_RM_RXREC;
  localparam [11:0] REC_END = `MTO_RM_RXREC + `MTO_RM_RXREC_PSTRIDE * PORTS;

  // Word slots inside one port's record block
  localparam [3:0] SLOT_RXLVL = 4'd4;
  localparam [1:0] SLOT_TXREC = 2'd2;
  localparam [3:0] SLOT_TXLVL = 4'd12;
  localparam [1:0] POP_WORD = 2'd3;

  // Interrupt register selects
  localparam SEL_STATUS = `MTO_IRQ_SEL_STATUS;
  localparam SEL_ENABLE = `MTO_IRQ_SEL_ENABLE;
  localparam SEL_FIFO_STATUS = `MTO_IRQ_SEL_FIFO_STATUS;
  localparam SEL_FIFO_ENABLE = `MTO_IRQ_SEL_FIFO_ENABLE;
  localparam SELS = `MTO_IRQ_SELS;

  // Pad the per-port inputs to the largest build
  wire [            MAX_PORTS-1:0] link_pad;
  wire [            MAX_PORTS-1:0] ph_ok_pad;
  wire [            MAX_PORTS-1:0] in_range_pad;
  wire [            MAX_PORTS-1:0] stopped_pad;
  wire [         32*MAX_PORTS-1:0] fdet_pad;
  wire [`MTO_HREC_W*MAX_PORTS-1:0] rx_data_pad;
  wire [`MTO_HREC_W*MAX_PORTS-1:0] tx_data_pad;
  wire [    LEVEL_W*MAX_PORTS-1:0] rx_level_pad;
  wire [    LEVEL_W*MAX_PORTS-1:0] tx_level_pad;
  wire [      PSH_W*MAX_PORTS-1:0] psh_pad;

  generate
    if (P < MAX_PORTS) begin : g_pad
      assign link_pad     = {{(MAX_PORTS - P) {1'b0}}, sts_link};
      assign ph_ok_pad    = {{(MAX_PORTS - P) {1'b0}}, sts_ph_ok};
      assign in_range_pad = {{(MAX_PORTS - P) {1'b0}}, sts_in_range};
      assign stopped_pad  = {{(MAX_PORTS - P) {1'b0}}, sts_stopped};
      assign fdet_pad     = {{(32 * (MAX_PORTS - P)) {1'b0}}, sts_fdet};
      assign rx_data_pad  = {{(`MTO_HREC_W * (MAX_PORTS - P)) {1'b0}}, rx_fifo_data};
      assign tx_data_pad  = {{(`MTO_HREC_W * (MAX_PORTS - P)) {1'b0}}, tx_fifo_data};
      assign rx_level_pad = {{(LEVEL_W * (MAX_PORTS - P)) {1'b0}}, rx_fifo_level};
      assign tx_level_pad = {{(LEVEL_W * (MAX_PORTS - P)) {1'b0}}, tx_fifo_level};
      assign psh_pad      = {{(PSH_W * (MAX_PORTS - P)) {1'b0}}, port_shadow};
    end else begin : g_full
      assign link_pad     = sts_link;
      assign ph_ok_pad    = sts_ph_ok;
      assign in_range_pad = sts_in_range;
      assign stopped_pad  = sts_stopped;
      assign fdet_pad     = sts_fdet;
      assign rx_data_pad  = rx_fifo_data;
      assign tx_data_pad  = tx_fifo_data;
      assign rx_level_pad = rx_fifo_level;
      assign tx_level_pad = tx_fifo_level;
      assign psh_pad      = port_shadow;
    end
  endgenerate

  // Split the address into fields
  wire [11:0] addr;
  wire        aligned;
  wire        read;
  wire        write;
  wire [ 5:0] sh_index;
  wire [ 2:0] psh_port;
  wire [ 1:0] psh_word;
  wire [ 2:0] psts_port;
  wire [ 2:0] fdet_port;
  wire [ 3:0] xcnt_index;
  wire [ 2:0] rec_port;
  wire [ 3:0] rec_slot;

  assign addr       = s_apb_paddr;
  assign aligned    = addr[1:0] == 2'b00;
  assign read       = !s_apb_pwrite;
  assign write      = s_apb_pwrite;
  assign sh_index   = addr[7:2] - SH_BASE[7:2];
  assign psh_port   = addr[6:4];
  assign psh_word   = addr[3:2];
  assign psts_port  = addr[4:2];
  assign fdet_port  = addr[4:2];
  assign cnt_port   = addr[8:6];
  assign xcnt_index = addr[5:2];
  assign rec_port   = addr[8:6];
  assign rec_slot   = addr[5:2];
  assign cnt_exch   = addr >= XCNT_BASE;
  assign cnt_cand   = addr >= CXCNT_BASE;
  assign cnt_index  = cnt_exch ? xcnt_index : addr[5:2];

  // Decode results
  reg [           31:0] prdata_next;
  reg                   error_next;
  reg                   shadow_hit_next;
  reg                   commit_req_next;
  reg                   capture_next;
  reg [   SH_WORDS-1:0] sh_sel_next;
  reg [PSH_WORDS*P-1:0] psh_sel_next;
  reg [          P-1:0] rx_pop_next;
  reg [          P-1:0] tx_pop_next;
  reg [       SELS-1:0] irq_sel_next;

  // Host record word w of a FIFO head entry
  function [31:0] record_word;
    input [`MTO_HREC_W-1:0] entry;
    input present;
    input coarse_valid;
    input [1:0] word;
    reg [`MTO_SEC_W-1:0] sec;
    begin
      sec = entry[`MTO_TS_SEC];
      case (word)
        2'd0:
        record_word = {
          entry[`MTO_HREC_SEQ_ID],
          entry[`MTO_HREC_DOMAIN],
          entry[`MTO_HREC_MSG_TYPE],
          1'b1,
          coarse_valid && entry[`MTO_HREC_COARSE],
          2'b00
        };
        2'd1: record_word = {entry[`MTO_TS_FRAC], sec[47:32]};
        2'd2: record_word = sec[31:0];
        default: record_word = {2'b00, entry[`MTO_TS_NS]};
      endcase
      if (!present) begin
        record_word = 32'd0;
      end
    end
  endfunction

  reg                       hit;
  reg                       read_only;
  reg     [`MTO_HREC_W-1:0] rx_head;
  reg     [`MTO_HREC_W-1:0] tx_head;
  reg                       rx_present;
  reg                       tx_present;

  integer                   i;

  always @* begin
    prdata_next     = 32'd0;
    hit             = 1'b0;
    read_only       = 1'b1;
    shadow_hit_next = 1'b0;
    commit_req_next = 1'b0;
    capture_next    = 1'b0;
    sh_sel_next     = {SH_WORDS{1'b0}};
    psh_sel_next    = {(PSH_WORDS * P) {1'b0}};
    rx_pop_next     = {P{1'b0}};
    tx_pop_next     = {P{1'b0}};
    irq_sel_next    = {SELS{1'b0}};

    rx_head         = rx_data_pad[`MTO_HREC_W*rec_port+:`MTO_HREC_W];
    tx_head         = tx_data_pad[`MTO_HREC_W*rec_port+:`MTO_HREC_W];
    rx_present      = |rx_level_pad[LEVEL_W*rec_port+:LEVEL_W];
    tx_present      = |tx_level_pad[LEVEL_W*rec_port+:LEVEL_W];

    // Single registers
    case (addr)
      `MTO_RM_ID: begin
        hit         = 1'b1;
        prdata_next = `MTO_RM_ID_ID_RST;
      end
      `MTO_RM_PARAMS: begin
        hit                                    = 1'b1;
        prdata_next[`MTO_RM_PARAMS_NUM_PORTS]  = NUM_PORTS[3:0];
        prdata_next[`MTO_RM_PARAMS_LOG2N]      = DDMTD_LOG2N[4:0];
        prdata_next[`MTO_RM_PARAMS_FIFO_DEPTH] = TS_FIFO_DEPTH[6:0];
      end
      `MTO_RM_COMMIT: begin
        hit             = 1'b1;
        read_only       = 1'b0;
        commit_req_next = s_apb_pstrb[0] && s_apb_pwdata[`MTO_RM_COMMIT_COMMIT];
      end
      `MTO_RM_COMMIT_STS: begin
        hit                                     = 1'b1;
        prdata_next[`MTO_RM_COMMIT_STS_PENDING] = pending;
        prdata_next[`MTO_RM_COMMIT_STS_REFUSED] = refused;
        prdata_next[`MTO_RM_COMMIT_STS_APPLIED] = applied;
        prdata_next[`MTO_RM_COMMIT_STS_FIELD]   = field;
      end
      `MTO_RM_GEN: begin
        hit         = 1'b1;
        prdata_next = generation;
      end
      `MTO_RM_SNAP: begin
        hit          = 1'b1;
        read_only    = 1'b0;
        capture_next = s_apb_pstrb[0] && s_apb_pwdata[`MTO_RM_SNAP_CAPTURE];
      end
      `MTO_RM_SNAP_SEC_HI: begin
        hit                                     = 1'b1;
        prdata_next[`MTO_RM_SNAP_SEC_HI_SEC_HI] = snap_sec[47:32];
      end
      `MTO_RM_SNAP_SEC_LO: begin
        hit         = 1'b1;
        prdata_next = snap_sec[31:0];
      end
      `MTO_RM_SNAP_NS: begin
        hit                             = 1'b1;
        prdata_next[`MTO_RM_SNAP_NS_NS] = snap_ns;
      end
      `MTO_RM_SNAP_FRAC: begin
        hit         = 1'b1;
        prdata_next = snap_frac;
      end
      `MTO_RM_IRQ_STATUS: begin
        hit                      = 1'b1;
        read_only                = 1'b0;
        prdata_next              = irq_status;
        irq_sel_next[SEL_STATUS] = 1'b1;
      end
      `MTO_RM_IRQ_ENABLE: begin
        hit                      = 1'b1;
        read_only                = 1'b0;
        prdata_next              = irq_enable;
        irq_sel_next[SEL_ENABLE] = 1'b1;
      end
      `MTO_RM_IRQ_RAW: begin
        hit         = 1'b1;
        prdata_next = irq_raw;
      end
      `MTO_RM_IRQ_FIFO_STATUS: begin
        hit                           = 1'b1;
        read_only                     = 1'b0;
        prdata_next                   = irq_fifo_status;
        irq_sel_next[SEL_FIFO_STATUS] = 1'b1;
      end
      `MTO_RM_IRQ_FIFO_ENABLE: begin
        hit                           = 1'b1;
        read_only                     = 1'b0;
        prdata_next                   = irq_fifo_enable;
        irq_sel_next[SEL_FIFO_ENABLE] = 1'b1;
      end
      `MTO_RM_IRQ_FIFO_RAW: begin
        hit         = 1'b1;
        prdata_next = irq_fifo_raw;
      end
      `MTO_RM_SERVO_STS: begin
        hit                                    = 1'b1;
        prdata_next[`MTO_RM_SERVO_STS_STATE]   = sts_servo_state;
        prdata_next[`MTO_RM_SERVO_STS_LOCKED]  = sts_locked;
        prdata_next[`MTO_RM_SERVO_STS_ALIGNED] = sts_aligned;
        prdata_next[`MTO_RM_SERVO_STS_OFS_BIG] = sts_ofs_big;
        prdata_next[`MTO_RM_SERVO_STS_REF_OK]  = sts_ref_ok;
      end
      `MTO_RM_FFW_HI: begin
        hit                                = 1'b1;
        prdata_next[`MTO_RM_FFW_HI_FFW_HI] = sts_ffw[39:32];
      end
      `MTO_RM_FFW_LO: begin
        hit         = 1'b1;
        prdata_next = sts_ffw[31:0];
      end
      `MTO_RM_TRIM_HI: begin
        hit                                  = 1'b1;
        prdata_next[`MTO_RM_TRIM_HI_TRIM_HI] = sts_trim[39:32];
      end
      `MTO_RM_TRIM_LO: begin
        hit         = 1'b1;
        prdata_next = sts_trim[31:0];
      end
      `MTO_RM_OFFSET_HI: begin
        hit         = 1'b1;
        prdata_next = sts_ofs[63:32];
      end
      `MTO_RM_OFFSET_LO: begin
        hit         = 1'b1;
        prdata_next = sts_ofs[31:0];
      end
      `MTO_RM_MPD: begin
        hit         = 1'b1;
        prdata_next = sts_mpd;
      end
      `MTO_RM_PHASE_ERR: begin
        hit         = 1'b1;
        prdata_next = sts_phase_err;
      end
      `MTO_RM_RESIDUE: begin
        hit         = 1'b1;
        prdata_next = sts_residue;
      end
      `MTO_RM_BIG_OFS_SEC: begin
        hit         = 1'b1;
        prdata_next = sts_big_sec;
      end
      `MTO_RM_BIG_OFS_NS: begin
        hit         = 1'b1;
        prdata_next = sts_big_ns;
      end
      `MTO_RM_CAND_STS: begin
        hit                                 = 1'b1;
        prdata_next[`MTO_RM_CAND_STS_VALID] = sts_cand_valid;
        prdata_next[`MTO_RM_CAND_STS_COUNT] = cand_count;
      end
      `MTO_RM_CAND_OFS_HI: begin
        hit         = 1'b1;
        prdata_next = sts_cand_ofs[63:32];
      end
      `MTO_RM_CAND_OFS_LO: begin
        hit         = 1'b1;
        prdata_next = sts_cand_ofs[31:0];
      end
      `MTO_RM_CAND_MPD: begin
        hit         = 1'b1;
        prdata_next = sts_cand_mpd;
      end
      `MTO_RM_PSTEP_HI: begin
        hit         = 1'b1;
        prdata_next = pstep_rem[63:32];
      end
      `MTO_RM_PSTEP_LO: begin
        hit         = 1'b1;
        prdata_next = pstep_rem[31:0];
      end
      default: begin
      end
    endcase

    // Global shadow bank
    if (addr >= SH_BASE && addr < SH_END && aligned) begin
      hit                   = 1'b1;
      read_only             = 1'b0;
      shadow_hit_next       = 1'b1;
      prdata_next           = shadow[32*sh_index+:32];
      sh_sel_next[sh_index] = 1'b1;
    end

    // Per-port shadow bank
    if (addr >= PSH_BASE && addr < PSH_END && aligned && psh_word < PSH_WORDS) begin
      hit                                       = 1'b1;
      read_only                                 = 1'b0;
      shadow_hit_next                           = 1'b1;
      prdata_next                               = psh_pad[PSH_W*psh_port+32*psh_word+:32];
      psh_sel_next[PSH_WORDS*psh_port+psh_word] = 1'b1;
    end

    // Port status
    if (addr >= PSTS_BASE && addr < PSTS_END && aligned) begin
      hit                                    = 1'b1;
      prdata_next[`MTO_RM_PORT_STS_LINK]     = link_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_PHASE_OK] = ph_ok_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_IN_RANGE] = in_range_pad[psts_port];
      prdata_next[`MTO_RM_PORT_STS_STOPPED]  = stopped_pad[psts_port];
    end

    if (addr >= FDET_BASE && addr < FDET_END && aligned) begin
      hit         = 1'b1;
      prdata_next = fdet_pad[32*fdet_port+:32];
    end

    // Counters
    if ((addr >= CNT_BASE && addr < CNT_END || addr >= XCNT_BASE && addr < XCNT_END ||
         addr >= CXCNT_BASE && addr < CXCNT_END) && aligned) begin
      hit         = 1'b1;
      prdata_next = cnt_word;
    end

    // Record windows, where a read of word 3 of a present record pops it
    if (addr >= REC_BASE && addr < REC_END && aligned) begin
      if (rec_slot[3:2] == 2'd0) begin
        hit         = 1'b1;
        prdata_next = record_word(rx_head, rx_present, 1'b1, rec_slot[1:0]);
        for (i = 0; i < P; i = i + 1) begin
          rx_pop_next[i] = read && rx_present && rec_slot[1:0] == POP_WORD && rec_port == i[2:0];
        end
      end
      if (rec_slot == SLOT_RXLVL) begin
        hit                              = 1'b1;
        prdata_next[`MTO_RM_RXLVL_LEVEL] = rx_level_pad[LEVEL_W*rec_port+:LEVEL_W];
      end
      if (rec_slot[3:2] == SLOT_TXREC) begin
        hit         = 1'b1;
        prdata_next = record_word(tx_head, tx_present, 1'b0, rec_slot[1:0]);
        for (i = 0; i < P; i = i + 1) begin
          tx_pop_next[i] = read && tx_present && rec_slot[1:0] == POP_WORD && rec_port == i[2:0];
        end
      end
      if (rec_slot == SLOT_TXLVL) begin
        hit                              = 1'b1;
        prdata_next[`MTO_RM_TXLVL_LEVEL] = tx_level_pad[LEVEL_W*rec_port+:LEVEL_W];
      end
    end

    // Writes reach only the writable registers
    error_next = !hit || (write && read_only);
    if (!hit || write) begin
      prdata_next = 32'd0;
    end
    if (!hit || read) begin
      sh_sel_next     = {SH_WORDS{1'b0}};
      psh_sel_next    = {(PSH_WORDS * P) {1'b0}};
      commit_req_next = 1'b0;
      capture_next    = 1'b0;
      irq_sel_next    = {SELS{1'b0}};
    end
    if (!hit || read_only) begin
      shadow_hit_next = 1'b0;
    end
  end

  assign read_data       = prdata_next;
  assign error           = error_next;
  assign shadow_hit      = shadow_hit_next;
  assign commit_req      = commit_req_next;
  assign capture         = capture_next;
  assign shadow_sel      = sh_sel_next;
  assign port_shadow_sel = psh_sel_next;
  assign rx_pop          = rx_pop_next;
  assign tx_pop          = tx_pop_next;
  assign irq_sel         = irq_sel_next;

endmodule
