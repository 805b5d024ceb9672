// Eufaula-CT shared widths, field positions and encodings.
`ifndef EUF_DEFS_VH
`define EUF_DEFS_VH

// GEOMETRY
`define EUF_TILE_W 4  // tile id, up to 16 tiles
`define EUF_XY_W 2  // one mesh coordinate, up to 4
`define EUF_NPORT 5
`define EUF_PORT_W 3
`define EUF_PORT_N 3'd0
`define EUF_PORT_E 3'd1
`define EUF_PORT_S 3'd2
`define EUF_PORT_WEST 3'd3
`define EUF_PORT_L 3'd4
`define EUF_PORT_BF 3'd5  // beamformer output, at BF_TILE only
`define EUF_NPORT_BF 6

// STREAMS
`define EUF_AXIS_W 128
`define EUF_TS_W 64
`define EUF_GROUP_W 9  // group index within a frame, G up to 512
`define EUF_CHAN_W 13  // channel index within a frame, N up to 8192
`define EUF_CBLK_W 5  // channel count in units of 512, 2 to 16
`define EUF_RND_W 8  // round number carried in head flits

// INGRESS HEADER BEAT
`define EUF_IH_TS_LSB 0
`define EUF_IH_PORT_LSB 64  // 4 bits
`define EUF_IH_FMT_BIT 68
`define EUF_IH_CBLK_LSB 69  // 5 bits
`define EUF_IH_SYNC_LSB 96  // 32 bits
`define EUF_IH_SYNC 32'hE0FA_C75A

// EGRESS HEADER BEAT
`define EUF_EH_TS_LSB 0
`define EUF_EH_CHAN_LSB 64  // 13 bits
`define EUF_EH_MASK_LSB 80  // 16 bits
`define EUF_EH_FMT_BIT 96
`define EUF_EH_SRC_LSB 97  // 2 bits, source count code
`define EUF_EH_EGR_BIT 99
`define EUF_EH_FLAG_BIT 100
`define EUF_EH_RQ_BIT 101
`define EUF_EH_BF_BIT 102  // beamformer block
`define EUF_EH_SYNC_LSB 112  // 16 bits
`define EUF_EH_SYNC 16'hEB0C

// FORMATS AND COUNT CODES
`define EUF_FMT_8B 1'b0  // 8+8, T = 4
`define EUF_FMT_4B 1'b1  // 4+4, T = 8
`define EUF_SRC_FULL 2'd0  // P sources
`define EUF_SRC_HALF 2'd1  // P/2 sources
`define EUF_SRC_QUARTER 2'd2  // P/4 sources
`define EUF_EGR_FULL 1'b0  // P egress ports
`define EUF_EGR_HALF 1'b1  // P/2 egress ports

// CELL AND STAGING
`define EUF_CELL_BEATS 8
`define EUF_CELL_FLITS 4
`define EUF_GROUP_CELLS 16
`define EUF_CELL_IDX_W 4
`define EUF_STG_SLOTS 32
`define EUF_STG_SLOT_W 5
`define EUF_STG_WORD_W 512
`define EUF_STG_RD_LAT 2  // request to first response word
`define EUF_STG_TAG_W 16  // timestamp bits kept per staging slot

// POINTER MOVE CODES
`define EUF_MOVE_W 2
`define EUF_MOVE_STAY 2'd0  // no move, or a load
`define EUF_MOVE_GROUP 2'd1  // one group on
`define EUF_MOVE_T4 2'd2  // group 0 of the next frame, T = 4
`define EUF_MOVE_T8 2'd3  // group 0 of the next frame, T = 8

// TIME BASE
`define EUF_SLOT_CYCLES 8
`define EUF_PHASE_W 3
`define EUF_ROUND_SLOTS 16
`define EUF_KSLOT_W 4

// CONFIGURATION WORD
`define EUF_CFG_RUN_BIT 0
`define EUF_CFG_FMT_BIT 1
`define EUF_CFG_SRC_LSB 2  // 2 bits
`define EUF_CFG_EGR_BIT 4
`define EUF_CFG_CBLK_LSB 5  // 5 bits
`define EUF_CFG_DRAIN_LSB 10  // 16 bits
`define EUF_CFG_LTO_LSB 26  // 16 bits
`define EUF_CFG_STS_LSB 42  // 64 bits
`define EUF_CFG_RQ_BIT 106
`define EUF_CFG_DETECT_BIT 107
`define EUF_CFG_ZERO_BIT 108
`define EUF_CFG_BF_EN_BIT 109
`define EUF_CFG_BF_STRIDE_LSB 110  // 2 bits, comb spacing 32 << stride
`define EUF_CFG_BF_OFFSET_LSB 112  // 8 bits
`define EUF_CFG_BF_LO_LSB 120  // 13 bits
`define EUF_CFG_BF_HI_LSB 133  // 13 bits
`define EUF_CFG_W 146
`define EUF_DRAIN_RST 16'd96
`define EUF_LTO_RST 16'd8192

// NOTIFICATION VECTOR, offsets above the P done bits
`define EUF_NV_HAVE 0
`define EUF_NV_WAIT 1
`define EUF_NV_NEAR 2
`define EUF_NV_PAST 3
`define EUF_NV_FORCE 4
`define EUF_NV_BUSY 5
`define EUF_NV_COMMIT 6
`define EUF_NV_NACK 7
`define EUF_NV_HALT 8
`define EUF_NV_EXTRA 9

// LINK FLIT BUNDLE, data above the control bits
`define EUF_LF_VALID 0
`define EUF_LF_VN 1
`define EUF_LF_VC 2
`define EUF_LF_HEAD 3
`define EUF_LF_TAIL 4
`define EUF_LF_DATA 5
`define EUF_LF_CTRL_W 5

// LOOKAHEAD BUNDLE, one cycle ahead of its flit
`define EUF_LA_VALID 0
`define EUF_LA_VN 1
`define EUF_LA_VC 2
`define EUF_LA_HEAD 3
`define EUF_LA_PORT_LSB 4  // output port at the receiving router
`define EUF_LA_DX_LSB 7  // destination of the packet, for the route one router further
`define EUF_LA_DY_LSB 9
`define EUF_LA_KIND_LSB 11  // 2 bits, kind of the packet, zero for VN1
`define EUF_LA_W 13

// CREDITS, one pulse per freed buffer entry, bit = vn * 2 + vc
`define EUF_CR_W 4
`define EUF_VN0_DEPTH 6
`define EUF_VN1_DEPTH 2

// SA-O RANK, thermometer code: a request that holds its downstream VC, then the wait classes of
// a VN0 head in its input VC
`define EUF_AGE_W 4
`define EUF_RANK_W 5

// HEAD FLIT FIELDS
`define EUF_HF_DX_LSB 0
`define EUF_HF_DY_LSB 2
`define EUF_HF_SX_LSB 4
`define EUF_HF_SY_LSB 6
`define EUF_HF_RND_LSB 8  // 8 bits
`define EUF_HF_GRP_LSB 16  // 9 bits
`define EUF_HF_J_LSB 25  // 4 bits
`define EUF_HF_FMT_BIT 29
`define EUF_HF_SRC_LSB 30  // 2 bits
`define EUF_HF_EGR_BIT 32
`define EUF_HF_KIND_LSB 33  // 2 bits
`define EUF_HF_TS_LSB 64  // 64 bits, only where the flit is at least 128 bits

// CELL KINDS
`define EUF_KIND_W 2
`define EUF_KIND_NORMAL 2'd0
`define EUF_KIND_COPY 2'd1  // normal, with a beamformer copy
`define EUF_KIND_BF 2'd2  // beamformer only, destination BF_TILE

// VN1 FLIT FIELDS
`define EUF_V1_OP_LSB 8  // 2 bits
`define EUF_V1_ERR_BIT 10
`define EUF_V1_ADDR_LSB 12  // 8 bits, byte offset in the tile window
`define EUF_V1_DATA_LSB 20  // 32 bits
`define EUF_V1_W 52
`define EUF_V1_RD 2'd0
`define EUF_V1_WR 2'd1
`define EUF_V1_RDRSP 2'd2
`define EUF_V1_WRRSP 2'd3

// CENTRAL REGISTERS, byte addresses
`define EUF_RA_ID 16'h0000
`define EUF_RA_CTRL 16'h0004
`define EUF_RA_STS_LO 16'h0008
`define EUF_RA_STS_HI 16'h000C
`define EUF_RA_DRAIN 16'h0010
`define EUF_RA_LTO 16'h0014
`define EUF_RA_CMD 16'h0018
`define EUF_RA_STATUS 16'h001C
`define EUF_RA_IRQ_STATUS 16'h0020
`define EUF_RA_IRQ_ENABLE 16'h0024
`define EUF_RA_ROUNDS 16'h0028
`define EUF_RA_SKIPS 16'h002C
`define EUF_RA_PTR_TS_LO 16'h0030
`define EUF_RA_PTR_TS_HI 16'h0034
`define EUF_RA_PTR_GROUP 16'h0038
`define EUF_RA_ACTIVE 16'h003C
`define EUF_RA_BF_SEL 16'h0040
`define EUF_RA_BF_RANGE 16'h0044
`define EUF_RA_BF_SEL_ACT 16'h0048
`define EUF_RA_BF_RANGE_ACT 16'h004C
`define EUF_RA_TILE_BASE 16'h1000  // tile t window at base + t * 0x100
`define EUF_ID_VALUE 32'h4555_4612  // "EUF", release 1.2

// CTRL AND ACTIVE FIELDS
`define EUF_CTRL_RUN_BIT 0
`define EUF_CTRL_FMT_BIT 1
`define EUF_CTRL_SRC_LSB 2
`define EUF_CTRL_EGR_BIT 4
`define EUF_CTRL_RQ_BIT 5
`define EUF_CTRL_DETECT_BIT 6
`define EUF_CTRL_ZERO_BIT 7
`define EUF_CTRL_CBLK_LSB 8  // 5 bits
`define EUF_CTRL_RST 32'h0000_0200  // stopped, 8+8, 16 sources, 16 egress, 1,024 channels

// BEAMFORMER SELECTION FIELDS, BF_SEL and BF_RANGE
`define EUF_BF_EN_BIT 0
`define EUF_BF_STRIDE_LSB 1  // 2 bits
`define EUF_BF_STRIDE_W 2
`define EUF_BF_OFFSET_LSB 8  // 8 bits
`define EUF_BF_OFFSET_W 8
`define EUF_BF_LO_LSB 0  // 13 bits
`define EUF_BF_HI_LSB 16  // 13 bits
`define EUF_BF_SEL_RST 32'h0000_0000  // selection off
`define EUF_BF_RANGE_RST 32'h1FFF_0000  // the whole band, channels 0 to 8,191

// CMD AND STATUS FIELDS
`define EUF_CMD_COMMIT_BIT 0
`define EUF_CMD_HALT_BIT 1
`define EUF_ST_PENDING_BIT 0
`define EUF_ST_HALTED_BIT 1
`define EUF_ST_RUNNING_BIT 2
`define EUF_ST_REFUSED_BIT 3
`define EUF_ST_APPLIED_BIT 4

// INTERRUPT CAUSES
`define EUF_IRQ_APPLIED 0
`define EUF_IRQ_REFUSED 1
`define EUF_IRQ_HALTED 2
`define EUF_IRQ_LATE 3
`define EUF_IRQ_OVERFLOW 4
`define EUF_IRQ_MASKED 5
`define EUF_IRQ_HDR_ERR 6
`define EUF_IRQ_LINK_DOWN 7
`define EUF_IRQ_RFI 8
`define EUF_IRQ_BF_DROP 9
`define EUF_IRQ_W 10

// TILE WINDOW, byte offsets
`define EUF_TA_CELLS_SENT 8'h00
`define EUF_TA_CELLS_RECV 8'h04
`define EUF_TA_BYPASS 8'h08
`define EUF_TA_HOPS 8'h0C
`define EUF_TA_LATE 8'h10
`define EUF_TA_OVERFLOW 8'h14
`define EUF_TA_MASKED 8'h18
`define EUF_TA_GAP 8'h1C
`define EUF_TA_DUP 8'h20
`define EUF_TA_HDR_ERR 8'h24
`define EUF_TA_LINK_DOWN 8'h28
`define EUF_TA_LATE_CELL 8'h2C
`define EUF_TA_LEN_ERR 8'h30
`define EUF_TA_DETECTED 8'h34
`define EUF_TA_FORCED 8'h38
`define EUF_TA_SATURATED 8'h3C
`define EUF_TA_SCHED 8'h40  // shadow table, 16 words
`define EUF_TA_SCHED_ACT 8'h80  // active table, 16 words, read only
`define EUF_TA_RFI_INDEX 8'hC0
`define EUF_TA_RFI_ENTRY 8'hC4
`define EUF_TA_FORKS 8'hC8
`define EUF_TA_BF_BLOCKS 8'hCC
`define EUF_TA_BF_DROPPED 8'hD0
`define EUF_TA_BF_MASKED 8'hD4

// TILE EVENTS TO THE COUNTERS
`define EUF_EV_CELL_SENT 0
`define EUF_EV_CELL_RECV 1
`define EUF_EV_LATE 2
`define EUF_EV_OVERFLOW 3
`define EUF_EV_GAP 4
`define EUF_EV_DUP 5
`define EUF_EV_HDR_ERR 6
`define EUF_EV_LINK_DOWN 7
`define EUF_EV_LATE_CELL 8
`define EUF_EV_LEN_ERR 9
`define EUF_EV_DETECTED 10
`define EUF_EV_FORCED 11
`define EUF_EV_W 12

// RFI CHANNEL TABLE ENTRY
`define EUF_RT_GAIN_LSB 0  // 16 bits, unsigned 4.12
`define EUF_RT_GAIN_W 16
`define EUF_RT_THR_LSB 16  // 15 bits, per valid source
`define EUF_RT_THR_W 15
`define EUF_RT_FORCE_BIT 31
`define EUF_RT_DEFAULT 32'h0000_1000  // no force, no threshold, unity gain
`define EUF_RT_THR_SHIFT 6  // the threshold counts 64 power units
`define EUF_RFI_POWER_W 26  // block power, 16 sources at full scale
`define EUF_RQ_LIMIT 7  // requantized components lie in -7 to +7
`define EUF_RQ_FRAC 12  // fraction bits of the gain
`define EUF_RQ_STAGES 2  // egress stages of the requantizer in every mode
`define EUF_PD_DEPTH 3  // cycles from a tail flit at the power tree to its cell's addition
`define EUF_DEC_DELAY 2  // cycles from a block release to its decision
`define EUF_SAT_W 6  // clipped components in one beat, up to 32

`endif
