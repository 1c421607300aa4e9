`ifndef LH_DEFS_VH
`define LH_DEFS_VH

// build sizes
`ifdef LH_REDUCED
`define LH_SUBCH 1
`define LH_SC_BITS 0
`define LH_RANKS 1
`define LH_BGS 2
`define LH_BG_BITS 1
`else
`define LH_SUBCH 2
`define LH_SC_BITS 1
`define LH_RANKS 2
`define LH_BGS 8
`define LH_BG_BITS 3
`endif
`define LH_BANKS_PER_BG 4
`define LH_BANKS (`LH_BGS * `LH_BANKS_PER_BG)
`define LH_PORTS 4

// axi
`define LH_AXI_ID_W 8
`define LH_AXI_ADDR_W 40
`define LH_AXI_DATA_W 512
`define LH_AXI_STRB_W 64
`define LH_AXI_LEN_W 8
`define LH_LINE_BYTES 64
`define LH_LINE_ADDR_W 34

`define LH_RESP_OKAY 2'b00
`define LH_RESP_EXOKAY 2'b01
`define LH_RESP_SLVERR 2'b10
`define LH_RESP_DECERR 2'b11

`define LH_BURST_FIXED 2'b00
`define LH_BURST_INCR 2'b01
`define LH_BURST_WRAP 2'b10

// per-port resources
`define LH_RD_TXNS 64
`define LH_WR_TXNS 32
`define LH_WTAG_W 5
`define LH_ROB_SLOTS 32
`define LH_ROB_SLOT_W 5
`define LH_WDB_SLOTS 32
`define LH_WDB_SLOT_W 5

// column commands that an open row takes while an aged miss waits at its bank; the
// formal build takes a shorter run to keep its traces short
`ifndef LH_AGED_ROW_CAS
`define LH_AGED_ROW_CAS 16
`endif

// scheduler queues, smaller for the formal build
`ifndef LH_RQ_DEPTH
`define LH_RQ_DEPTH 64
`define LH_RQ_IDX_W 6
`endif
`ifndef LH_WQ_DEPTH
`define LH_WQ_DEPTH 32
`define LH_WQ_IDX_W 5
`endif
`define LH_MERGE_LINES 4

// mitigation queue entries per bank
`define LH_MIT_DEPTH 4

// decoded dram address
`define LH_ROW_W 16
`define LH_COL_W 7
`define LH_BANK_W 2
`define LH_BGF_W 3
`define LH_SB_W 2

// low column bits of the line address, field COL_LOW of MAP_CFG
`define LH_COL_LOW_W 3
`define LH_COL_LOW_MAX 4
`define LH_COL_LOW_RESET 3'd3
`define LH_MAP_CFG_COL_LOW 12

`define LH_A_COL 0
`define LH_A_ROW 7
`define LH_A_SB 23
`define LH_A_BANK 25
`define LH_A_BG 27
`define LH_A_RANK 30
`define LH_A_W 31

// read line request record, port to scheduler
`define LH_RQ_CLASS 0
`define LH_RQ_SLOT 2
`define LH_RQ_ADDR 7
`define LH_RQ_W 38

// write line request record, port to scheduler
`define LH_WQ_CLASS 0
`define LH_WQ_PARTIAL 2
`define LH_WQ_TAG 3
`define LH_WQ_ADDR 8
`define LH_WQ_W 39

// read tag carried from RD issue to the return path
`define LH_RT_KIND_DEMAND 2'd0
`define LH_RT_KIND_MERGE 2'd1
`define LH_RT_KIND_SCRUB 2'd2
`define LH_RT_SLOT 0
`define LH_RT_PORT 6
`define LH_RT_KIND 8
`define LH_RT_W 10

// ecc event record, ecc to the ras registers
`define LH_EV_TYPE 0
`define LH_EV_SOURCE 2
`define LH_EV_DEVICE 4
`define LH_EV_ADDR 8
`define LH_EV_W 39
`define LH_EV_TYPE_NONE 2'd0
`define LH_EV_TYPE_CE 2'd1
`define LH_EV_TYPE_EC 2'd2
`define LH_EV_TYPE_UE 2'd3
`define LH_DEVICE_NONE 4'd15

// phy command word
`define LH_OP_NOP 4'd0
`define LH_OP_ACT 4'd1
`define LH_OP_PRE 4'd2
`define LH_OP_PREAB 4'd3
`define LH_OP_REFAB 4'd4
`define LH_OP_REFSB 4'd5
`define LH_OP_PDE 4'd6
`define LH_OP_PDX 4'd7
`define LH_OP_SRE 4'd8
`define LH_OP_SRX 4'd9
`define LH_OP_RD 4'd10
`define LH_OP_RDA 4'd11
`define LH_OP_WR 4'd12
`define LH_OP_WRA 4'd13

`define LH_C_OP 0
`define LH_C_PHASE 4
`define LH_C_RANK 7
`define LH_C_BG 8
`define LH_C_BANK 11
`define LH_C_ROW 13
`define LH_C_COL 29
`define LH_CMD_W 36

`define LH_ROW_PHASE 3'd0
`define LH_COL_PHASE 3'd4

// dram burst word: 16 beats of 40 bits, device d of beat b at bit b*40+d*4
`define LH_DEVICES 10
`define LH_BEAT_W 40
`define LH_BEATS 16
`define LH_BURST_W 640
`define LH_LINE_W 512

// apb
`define LH_APB_ADDR_W 12

// register offsets
`define LH_REG_CTRL 12'h000
`define LH_REG_APPLY 12'h004
`define LH_REG_LOCK 12'h008
`define LH_REG_STATUS 12'h00C
`define LH_REG_IRQ_STATUS 12'h010
`define LH_REG_IRQ_MASK 12'h014
`define LH_REG_VERSION 12'h018
`define LH_REG_BUILD 12'h01C
`define LH_REG_ECC_CE0 12'h020
`define LH_REG_ECC_UE0 12'h024
`define LH_REG_ECC_CE1 12'h028
`define LH_REG_ECC_UE1 12'h02C
`define LH_REG_PHY_ERR0 12'h030
`define LH_REG_PHY_ERR1 12'h034

`define LH_REG_MAP_CFG 12'h040
`define LH_REG_MAP_XOR0 12'h044
`define LH_REG_MAP_XOR1 12'h048
`define LH_REG_MAP_XOR2 12'h04C
`define LH_REG_MAP_XOR3 12'h050

`define LH_REG_T_RCD 12'h080
`define LH_REG_T_RP 12'h084
`define LH_REG_T_RAS 12'h088
`define LH_REG_T_RC 12'h08C
`define LH_REG_T_RRD_S 12'h090
`define LH_REG_T_RRD_L 12'h094
`define LH_REG_T_CCD_S 12'h098
`define LH_REG_T_CCD_L 12'h09C
`define LH_REG_T_FAW 12'h0A0
`define LH_REG_T_WTR_S 12'h0A4
`define LH_REG_T_WTR_L 12'h0A8
`define LH_REG_T_RTW 12'h0AC
`define LH_REG_T_RTP 12'h0B0
`define LH_REG_T_WR 12'h0B4
`define LH_REG_T_RANK 12'h0B8
`define LH_REG_T_RFC1 12'h0BC
`define LH_REG_T_RFCSB 12'h0C0
`define LH_REG_T_REFI 12'h0C4
`define LH_REG_T_REFI2 12'h0C8
`define LH_REG_REF_CTRL 12'h0CC
`define LH_REG_LAT 12'h0D0

`define LH_REG_SCHED_WM 12'h100
`define LH_REG_AGE_CAP 12'h104
`define LH_REG_INS_AGE_CAP 12'h108
`define LH_REG_RANK_RUN 12'h10C
`define LH_REG_PORT_CAP 12'h110
`define LH_REG_PAGE 12'h114
`define LH_REG_QOS_MAP 12'h118
`define LH_REG_THROTTLE 12'h11C

`define LH_REG_RH_CFG 12'h140
`define LH_REG_RH_THRESH 12'h144
`define LH_REG_RH_PROB 12'h148
`define LH_REG_RH_SEED 12'h14C
`define LH_REG_RH_WINDOW 12'h150
`define LH_REG_METER_IVL 12'h154
`define LH_REG_METER_BUDGET 12'h158
`define LH_REG_RH_STATUS 12'h160
`define LH_REG_RH_INJECT 12'h164
`define LH_REG_RH_MIT_COUNT 12'h180
`define LH_REG_RH_MIT_SAMPLE 12'h184
`define LH_REG_RH_MIT_ACTS 12'h188
`define LH_REG_RH_TO_HEAVY 12'h18C
`define LH_REG_RH_HEAVY_WINDOWS 12'h190
`define LH_REG_RH_TO_LIGHT 12'h194
`define LH_REG_RH_ACT_STALLS 12'h198
`define LH_REG_RH_THROTTLES 12'h19C
`define LH_REG_RH_PARITY_ERRS 12'h1A0
`define LH_REG_MARK0 12'h200
`define LH_REG_MARK1 12'h204
`define LH_REG_MARK_CFG 12'h208
`define LH_REG_ECC_EC0 12'h20C
`define LH_REG_ECC_EC1 12'h210
`define LH_REG_LOG_STATUS 12'h214
`define LH_REG_LOG_FIRST_INFO 12'h220
`define LH_REG_LOG_FIRST_ROW 12'h224
`define LH_REG_LOG_LATEST_INFO 12'h228
`define LH_REG_LOG_LATEST_ROW 12'h22C
`define LH_REG_SCRUB_CTRL 12'h240
`define LH_REG_SCRUB_INTERVAL 12'h244

`define LH_VERSION 32'h0001_0000

`endif
