// Marettimo-PTP shared definitions

`ifndef MTO_DEFS_VH
`define MTO_DEFS_VH

// XGMII control characters
`define MTO_XGMII_IDLE 8'h07
`define MTO_XGMII_START 8'hFB
`define MTO_XGMII_TERM 8'hFD
`define MTO_XGMII_ERROR 8'hFE
`define MTO_XGMII_PRE 8'h55
`define MTO_XGMII_SFD 8'hD5

// PTP message types
`define MTO_MSG_SYNC 4'h0
`define MTO_MSG_DELAY_REQ 4'h1
`define MTO_MSG_PDELAY_REQ 4'h2
`define MTO_MSG_PDELAY_RESP 4'h3
`define MTO_MSG_FOLLOW_UP 4'h8
`define MTO_MSG_DELAY_RESP 4'h9
`define MTO_MSG_PDELAY_RESP_FUP 4'hA

// Encapsulations
`define MTO_ENC_ETH 2'd0
`define MTO_ENC_IPV4 2'd1
`define MTO_ENC_IPV6 2'd2

// Parser frame status codes
`define MTO_PST_W 3
`define MTO_PST_OK 3'd0
`define MTO_PST_NOT_PTP 3'd1
`define MTO_PST_BAD_FCS 3'd2
`define MTO_PST_ABORT 3'd3
`define MTO_PST_RUNT 3'd4
`define MTO_PST_MALFORMED 3'd5

// Timestamp {sec, ns, frac}, frac in 2^-16 ns
`define MTO_SEC_W 48
`define MTO_NS_W 30
`define MTO_TFRAC_W 16
`define MTO_TS_W 94
`define MTO_TS_SEC 93:46
`define MTO_TS_NS 45:16
`define MTO_TS_FRAC 15:0

// Wire timestamp {sec 48, ns 32}
`define MTO_WTS_W 80

// PTP portIdentity {clockIdentity 64, portNumber 16}
`define MTO_PID_W 80

// Exchange counter increments, one bit per XCNT slot
`define MTO_XCNT_W 10

// Generation tag
`define MTO_GEN_W 8

// Frame tag that pairs an SFD with its parse result
`define MTO_TAG_W 4

// Byte offset of the PTP header in a frame
`define MTO_HOFF_W 11

// Pending known step carried with a timestamp, signed, 2^-16 ns
`define MTO_PSTEP_W 48

// Parse result field widths
`define MTO_MSG_TYPE_W 4
`define MTO_DOMAIN_W 8
`define MTO_CORR_W 64
`define MTO_SEQ_ID_W 16

// Parse result bundle
`define MTO_PR_W 350
`define MTO_PR_MSG_TYPE 3:0
`define MTO_PR_DOMAIN 11:4
`define MTO_PR_FLAGS 27:12
`define MTO_PR_CORR 91:28
`define MTO_PR_SRC_ID 171:92
`define MTO_PR_SEQ_ID 187:172
`define MTO_PR_BODY_TS 267:188
`define MTO_PR_BODY_SEC 267:220
`define MTO_PR_BODY_NS 219:188
`define MTO_PR_REQ_ID 347:268
`define MTO_PR_ENCAP 349:348

// PTP flag bits within the flags field (octet 6 in [15:8], octet 7 in [7:0])
`define MTO_FLAG_TWO_STEP 9

// RX record to the exchange
`define MTO_RXR_W 510
`define MTO_RXR_PR 349:0
`define MTO_RXR_TS 443:350
`define MTO_RXR_GEN 451:444
`define MTO_RXR_CFG_GEN 459:452
`define MTO_RXR_COARSE 460
`define MTO_RXR_EVENT 461
`define MTO_RXR_PSTEP 509:462

// TX record to the exchange
`define MTO_TXR_W 186
`define MTO_TXR_MSG_TYPE 3:0
`define MTO_TXR_DOMAIN 11:4
`define MTO_TXR_SEQ_ID 27:12
`define MTO_TXR_TS 121:28
`define MTO_TXR_GEN 129:122
`define MTO_TXR_CFG_GEN 137:130
`define MTO_TXR_PSTEP 185:138

// Host record FIFO entry
`define MTO_HREC_W 123
`define MTO_HREC_TS 93:0
`define MTO_HREC_COARSE 94
`define MTO_HREC_MSG_TYPE 98:95
`define MTO_HREC_DOMAIN 106:99
`define MTO_HREC_SEQ_ID 122:107

// Record FIFO level, up to 64 entries
`define MTO_LEVEL_W 7
// TOD pipeline depths in core cycles
`define MTO_TX_LA 12
`define MTO_HIST_D 16
`define MTO_TX_LAT 13

// Interrupt register selects of the APB decode
`define MTO_IRQ_SEL_STATUS 0
`define MTO_IRQ_SEL_ENABLE 1
`define MTO_IRQ_SEL_FIFO_STATUS 2
`define MTO_IRQ_SEL_FIFO_ENABLE 3
`define MTO_IRQ_SELS 4

// Core cycle counter sampled by the RX domain
`define MTO_CCNT_W 6

// Fixed-point widths
`define MTO_PH_W 32
`define MTO_TRK_PH_W 48
`define MTO_TRK_RATE_W 40
`define MTO_FDET_W 32
`define MTO_FFW_W 40
`define MTO_TRIM_W 40
`define MTO_OFS_W 64
`define MTO_GAIN_W 23
// TOD commands, slew in 2^-48 ns, alignment move in 2^-32 cycle, pending step in 2^-32 ns
`define MTO_SLEW_W 64
`define MTO_ALIGN_W 32
`define MTO_PEND_W 64

// Servo states, as read in SERVO_STS.STATE
`define MTO_ST_W 3
`define MTO_ST_FREE 3'd0
`define MTO_ST_FLL 3'd1
`define MTO_ST_PLL 3'd2
`define MTO_ST_HOLD 3'd3

// Nominal period in TOD units
`define MTO_T_NS 30'd2
`define MTO_T_FRAC48 48'h8F5C_28F5_C28F
// Lane 4 offset, round(1.28 ns * 2^16)
`define MTO_LANE4_OFS 17'd83886

`endif
