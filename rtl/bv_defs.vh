// Shared constants, field positions and bus layouts of the vector unit.
`ifndef BV_DEFS_VH
`define BV_DEFS_VH

// GEOMETRY
`define BV_VLEN 1024
`define BV_XLEN 64
`define BV_LANES 4
`define BV_LANE_W 64
`define BV_LANE_BYTES 8
`define BV_GROUP_W 256
`define BV_GROUP_BYTES 32
`define BV_GROUPS 4
`define BV_GROUP_IDX_W 2
`define BV_LANE_IDX_W 2
`define BV_BANKS 4
`define BV_AREGS 32
`define BV_AREG_W 5
`define BV_PREGS 64
`define BV_PREG_W 6
`define BV_ROB_DEPTH 32
`define BV_ROB_W 5
`define BV_KILL_APPLY_CYCLES 2
`define BV_IQ_DEPTH 8
`define BV_IQ_W 3
`define BV_VL_W 11
`define BV_MAXREG 8
`define BV_RELEASE_CAP 24
`define BV_KILL_APPLY_CYCLES 2

// MEMORY
`define BV_VA_W 39
`define BV_VPN_W 27
`define BV_PAGE_BITS 12
`define BV_MEGA_BITS 21
`define BV_LINE_BYTES 64
`define BV_LINE_BITS 6
`define BV_BEAT_BITS 5
`define BV_AXI_DATA_W 256
`define BV_AXI_STRB_W 32
`define BV_AXI_RID_W 6
`define BV_AXI_WID_W 4
`define BV_READ_IDS 64
`define BV_WRITE_IDS 16
`define BV_WALKS 4
`define BV_WALK_ID_W 2
`define BV_TLB_ENTRIES 32

// PTE permission bits, in PTE order
`define BV_PERM_W 6
`define BV_PERM_R 0
`define BV_PERM_W_BIT 1
`define BV_PERM_X 2
`define BV_PERM_U 3
`define BV_PERM_A 4
`define BV_PERM_D 5

// walker fault codes
`define BV_PTW_OK 2'd0
`define BV_PTW_PAGE 2'd1
`define BV_PTW_ACCESS 2'd2

// privilege
`define BV_PRIV_U 2'd0
`define BV_PRIV_S 2'd1
`define BV_PRIV_M 2'd3

// TLB lookup answer
`define BV_TLB_HIT 2'd0
`define BV_TLB_MISS 2'd1
`define BV_TLB_FAULT 2'd2

// TRAP CAUSES
`define BV_CAUSE_W 5
`define BV_CAUSE_ILLEGAL 5'd2
`define BV_CAUSE_LD_MISALIGN 5'd4
`define BV_CAUSE_LD_ACCESS 5'd5
`define BV_CAUSE_ST_MISALIGN 5'd6
`define BV_CAUSE_ST_ACCESS 5'd7
`define BV_CAUSE_LD_PAGE 5'd13
`define BV_CAUSE_ST_PAGE 5'd15

// INSTRUCTION FIELDS
`define BV_OPCODE 6:0
`define BV_VD 11:7
`define BV_FUNCT3 14:12
`define BV_VS1 19:15
`define BV_RS1 19:15
`define BV_VS2 24:20
`define BV_RS2 24:20
`define BV_VM 25
`define BV_FUNCT6 31:26
`define BV_MOP 27:26
`define BV_MEW 28
`define BV_NF 31:29
`define BV_LUMOP 24:20
`define BV_ZIMM11 30:20
`define BV_ZIMM10 29:20

// major opcodes
`define BV_OP_V 7'b1010111
`define BV_OP_LOAD_FP 7'b0000111
`define BV_OP_STORE_FP 7'b0100111

// OP-V funct3
`define BV_OPIVV 3'b000
`define BV_OPFVV 3'b001
`define BV_OPMVV 3'b010
`define BV_OPIVI 3'b011
`define BV_OPIVX 3'b100
`define BV_OPFVF 3'b101
`define BV_OPMVX 3'b110
`define BV_OPCFG 3'b111

// memory mop
`define BV_MOP_UNIT 2'b00
`define BV_MOP_IDX_UNORD 2'b01
`define BV_MOP_STRIDED 2'b10
`define BV_MOP_IDX_ORD 2'b11

// unit-stride lumop and sumop
`define BV_LUMOP_PLAIN 5'b00000
`define BV_LUMOP_WHOLE 5'b01000
`define BV_LUMOP_MASK 5'b01011
`define BV_LUMOP_FF 5'b10000

// memory width field to EEW code
`define BV_WIDTH_E8 3'b000
`define BV_WIDTH_E16 3'b101
`define BV_WIDTH_E32 3'b110
`define BV_WIDTH_E64 3'b111

// VTYPE
`define BV_VSEW 5:3
`define BV_VLMUL 2:0
`define BV_VTA 6
`define BV_VMA 7
`define BV_VILL 63
`define BV_SEW_8 3'd0
`define BV_SEW_16 3'd1
`define BV_SEW_32 3'd2
`define BV_SEW_64 3'd3
`define BV_LMUL_1 3'd0
`define BV_LMUL_2 3'd1
`define BV_LMUL_4 3'd2
`define BV_LMUL_8 3'd3
`define BV_LMUL_F8 3'd5
`define BV_LMUL_F4 3'd6
`define BV_LMUL_F2 3'd7

// OPI funct6 (integer and fixed point)
`define BV_F6_VADD 6'b000000
`define BV_F6_VANDN 6'b000001
`define BV_F6_VSUB 6'b000010
`define BV_F6_VRSUB 6'b000011
`define BV_F6_VMINU 6'b000100
`define BV_F6_VMIN 6'b000101
`define BV_F6_VMAXU 6'b000110
`define BV_F6_VMAX 6'b000111
`define BV_F6_VAND 6'b001001
`define BV_F6_VOR 6'b001010
`define BV_F6_VXOR 6'b001011
`define BV_F6_VRGATHER 6'b001100
`define BV_F6_VSLIDEUP 6'b001110
`define BV_F6_VRGATHEREI16 6'b001110
`define BV_F6_VSLIDEDOWN 6'b001111
`define BV_F6_VADC 6'b010000
`define BV_F6_VMADC 6'b010001
`define BV_F6_VSBC 6'b010010
`define BV_F6_VMSBC 6'b010011
`define BV_F6_VMERGE 6'b010111
`define BV_F6_VMSEQ 6'b011000
`define BV_F6_VMSNE 6'b011001
`define BV_F6_VMSLTU 6'b011010
`define BV_F6_VMSLT 6'b011011
`define BV_F6_VMSLEU 6'b011100
`define BV_F6_VMSLE 6'b011101
`define BV_F6_VMSGTU 6'b011110
`define BV_F6_VMSGT 6'b011111
`define BV_F6_VSADDU 6'b100000
`define BV_F6_VSADD 6'b100001
`define BV_F6_VSSUBU 6'b100010
`define BV_F6_VSSUB 6'b100011
`define BV_F6_VSLL 6'b100101
`define BV_F6_VSMUL 6'b100111
`define BV_F6_VMVR 6'b100111
`define BV_F6_VSRL 6'b101000
`define BV_F6_VSRA 6'b101001
`define BV_F6_VSSRL 6'b101010
`define BV_F6_VSSRA 6'b101011
`define BV_F6_VNSRL 6'b101100
`define BV_F6_VNSRA 6'b101101
`define BV_F6_VNCLIPU 6'b101110
`define BV_F6_VNCLIP 6'b101111
`define BV_F6_VWREDSUMU 6'b110000
`define BV_F6_VWREDSUM 6'b110001

// OPM funct6 (mask, multiply, divide, permute)
`define BV_F6_VREDSUM 6'b000000
`define BV_F6_VREDAND 6'b000001
`define BV_F6_VREDOR 6'b000010
`define BV_F6_VREDXOR 6'b000011
`define BV_F6_VREDMINU 6'b000100
`define BV_F6_VREDMIN 6'b000101
`define BV_F6_VREDMAXU 6'b000110
`define BV_F6_VREDMAX 6'b000111
`define BV_F6_VAADDU 6'b001000
`define BV_F6_VAADD 6'b001001
`define BV_F6_VASUBU 6'b001010
`define BV_F6_VASUB 6'b001011
`define BV_F6_VSLIDE1UP 6'b001110
`define BV_F6_VSLIDE1DOWN 6'b001111
`define BV_F6_VWXUNARY0 6'b010000
`define BV_F6_VXUNARY0 6'b010010
`define BV_F6_VMUNARY0 6'b010100
`define BV_F6_VCOMPRESS 6'b010111
`define BV_F6_VMANDN 6'b011000
`define BV_F6_VMAND 6'b011001
`define BV_F6_VMOR 6'b011010
`define BV_F6_VMXOR 6'b011011
`define BV_F6_VMORN 6'b011100
`define BV_F6_VMNAND 6'b011101
`define BV_F6_VMNOR 6'b011110
`define BV_F6_VMXNOR 6'b011111
`define BV_F6_VDIVU 6'b100000
`define BV_F6_VDIV 6'b100001
`define BV_F6_VREMU 6'b100010
`define BV_F6_VREM 6'b100011
`define BV_F6_VMULHU 6'b100100
`define BV_F6_VMUL 6'b100101
`define BV_F6_VMULHSU 6'b100110
`define BV_F6_VMULH 6'b100111
`define BV_F6_VMADD 6'b101001
`define BV_F6_VNMSUB 6'b101011
`define BV_F6_VMACC 6'b101101
`define BV_F6_VNMSAC 6'b101111
`define BV_F6_VWADDU 6'b110000
`define BV_F6_VWADD 6'b110001
`define BV_F6_VWSUBU 6'b110010
`define BV_F6_VWSUB 6'b110011
`define BV_F6_VWADDU_W 6'b110100
`define BV_F6_VWADD_W 6'b110101
`define BV_F6_VWSUBU_W 6'b110110
`define BV_F6_VWSUB_W 6'b110111
`define BV_F6_VWMULU 6'b111000
`define BV_F6_VWMULSU 6'b111010
`define BV_F6_VWMUL 6'b111011
`define BV_F6_VWMACCU 6'b111100
`define BV_F6_VWMACC 6'b111101
`define BV_F6_VWMACCUS 6'b111110
`define BV_F6_VWMACCSU 6'b111111

// vs1 selectors of the unary groups
`define BV_VWXUNARY0_VMV_X_S 5'b00000
`define BV_VWXUNARY0_VCPOP 5'b10000
`define BV_VWXUNARY0_VFIRST 5'b10001
`define BV_VRXUNARY0_VMV_S_X 5'b00000
`define BV_VXUNARY0_VZEXT_VF8 5'b00010
`define BV_VXUNARY0_VSEXT_VF8 5'b00011
`define BV_VXUNARY0_VZEXT_VF4 5'b00100
`define BV_VXUNARY0_VSEXT_VF4 5'b00101
`define BV_VXUNARY0_VZEXT_VF2 5'b00110
`define BV_VXUNARY0_VSEXT_VF2 5'b00111
`define BV_VMUNARY0_VMSBF 5'b00001
`define BV_VMUNARY0_VMSOF 5'b00010
`define BV_VMUNARY0_VMSIF 5'b00011
`define BV_VMUNARY0_VIOTA 5'b10000
`define BV_VMUNARY0_VID 5'b10001

// FUNCTIONAL-UNIT CLASSES
`define BV_CLS_W 3
`define BV_CLS_LD 3'd0
`define BV_CLS_ST 3'd1
`define BV_CLS_INT 3'd2
`define BV_CLS_MUL 3'd3
`define BV_CLS_FP 3'd4
`define BV_CLS_PERM 3'd5
`define BV_LANE_CLASSES 3
`define BV_LCLS_INT 0
`define BV_LCLS_MUL 1
`define BV_LCLS_FP 2

// OPERAND SHAPES
`define BV_SHAPE_W 3
`define BV_SHAPE_ELEM 3'd0
`define BV_SHAPE_WIDEN 3'd1
`define BV_SHAPE_WIDEN_W 3'd2
`define BV_SHAPE_NARROW 3'd3
`define BV_SHAPE_MASKGEN 3'd4
`define BV_SHAPE_WHOLE 3'd5
`define BV_SHAPE_MEM 3'd6
`define BV_SHAPE_EXT 3'd7

// LANE-0 TIMING
`define BV_LAT_ALU 1
`define BV_LAT_MUL 3
`define BV_LAT_FMA 5
`define BV_XLANE_D 3
`define BV_WAKE_LEAD 2
`define BV_KILL_APPLY_CYCLES 2

// ITERATIVE UNITS
// Cycles from a divider's start in a lane to its held result, per SEW or FP format. The result
// stays in the unit until that lane's next divider start, so its write may come at any later cycle.
`define BV_DIV_RUN_E8 6
`define BV_DIV_RUN_E16 10
`define BV_DIV_RUN_E32 18
`define BV_DIV_RUN_E64 34
`define BV_FDIV_RUN_H 11
`define BV_FDIV_RUN_S 18
`define BV_FDIV_RUN_D 32

// MICRO-OP BUS (dispatch to scheduler and queues)
`define BV_PLIST_W 48
`define BV_UOP_INSN_LSB 0
`define BV_UOP_INSN 31:0
`define BV_UOP_ROB 36:32
`define BV_UOP_CLS 39:37
`define BV_UOP_SHAPE 42:40
`define BV_UOP_SEW 45:43
`define BV_UOP_EEW 48:46
`define BV_UOP_LMUL 51:49
`define BV_UOP_VL 62:52
`define BV_UOP_VSTART 73:63
`define BV_UOP_IDX 76:74
`define BV_UOP_NREG 80:77
`define BV_UOP_NIDX 84:81
`define BV_UOP_NF 87:85
`define BV_UOP_SCALAR 151:88
`define BV_UOP_RS2 215:152
`define BV_UOP_FRM 218:216
`define BV_UOP_VXRM 220:219
`define BV_UOP_PRIV 222:221
`define BV_UOP_SUM 223
`define BV_UOP_MXR 224
`define BV_UOP_PD 272:225
`define BV_UOP_POLD 320:273
`define BV_UOP_P1 368:321
`define BV_UOP_P2 416:369
`define BV_UOP_P3 464:417
`define BV_UOP_PM 470:465
`define BV_UOP_ZOLD 478:471
`define BV_UOP_Z1 486:479
`define BV_UOP_Z2 494:487
`define BV_UOP_Z3 502:495
`define BV_UOP_ZM 503
`define BV_UOP_W 504

// READ-AHEAD DESCRIPTOR (scheduler to lane sequencer, one per lane class, valid only)
`define BV_AHD_ROB 4:0
`define BV_AHD_IDX 7:5
`define BV_AHD_P1 13:8
`define BV_AHD_Z1 14
`define BV_AHD_R1 15
`define BV_AHD_P2 21:16
`define BV_AHD_Z2 22
`define BV_AHD_R2 23
`define BV_AHD_POLD 29:24
`define BV_AHD_ZOLD 30
`define BV_AHD_ROLD 31
`define BV_AHD_W 32

// GROUP-OP BUS (scheduler to lane sequencer, one per lane class)
`define BV_GOP_INSN 31:0
`define BV_GOP_ROB 36:32
`define BV_GOP_SHAPE 39:37
`define BV_GOP_SEW 42:40
`define BV_GOP_LMUL 45:43
`define BV_GOP_VL 56:46
`define BV_GOP_VSTART 67:57
`define BV_GOP_IDX 70:68
`define BV_GOP_STEP 75:71
`define BV_GOP_FIRST 76
`define BV_GOP_LAST 77
`define BV_GOP_SCALAR 141:78
`define BV_GOP_FRM 144:142
`define BV_GOP_VXRM 146:145
`define BV_GOP_PD 152:147
`define BV_GOP_GD 154:153
`define BV_GOP_POLD 160:155
`define BV_GOP_ZOLD 161
`define BV_GOP_P1 167:162
`define BV_GOP_G1 169:168
`define BV_GOP_Z1 170
`define BV_GOP_P2 176:171
`define BV_GOP_G2 178:177
`define BV_GOP_Z2 179
`define BV_GOP_PM 185:180
`define BV_GOP_ZM 186
`define BV_GOP_RD1 187
`define BV_GOP_RD2 188
`define BV_GOP_RDOLD 189
`define BV_GOP_RDM 190
`define BV_GOP_WR 191
`define BV_GOP_W 192

// LANE BUSES (sequencer to lanes and back; layout owned by the sequencer)
// Cross-lane operands are read this many cycles ahead of lane-local ones.
`define BV_XLANE_AHEAD (`BV_XLANE_D + 1)
`define BV_SEQ_HORIZON 22

// bank read field, one per bank
`define BV_LRD_W 13
`define BV_LRD_EN 0
`define BV_LRD_ADDR 6:1
`define BV_LRD_FILL 7  // the word goes into a collector buffer
`define BV_LRD_CLS 9:8
`define BV_LRD_BUF 10
`define BV_LRD_SLOT 12:11

// bank write field, one per bank
`define BV_LWR_W 16
`define BV_LWR_EN 0
`define BV_LWR_ADDR 6:1
`define BV_LWR_SRC 10:7
`define BV_LWR_OLD_EN 11
`define BV_LWR_OLD_BANK 13:12
`define BV_LWR_AGE 15:14

// write sources
`define BV_WSRC_FU 4'd0
`define BV_WSRC_XWR 4'd3
`define BV_WSRC_LD 4'd6
`define BV_WSRC_PM 4'd7
`define BV_WSRC_COPY 4'd8
`define BV_WSRC_DIV 4'd9
`define BV_WSRC_FDIV 4'd10

// functional-unit start field, one per lane class
`define BV_LFU_W 164
`define BV_LFU_VALID 0
`define BV_LFU_INSN 32:1
`define BV_LFU_SEW 35:33
`define BV_LFU_RM 38:36
`define BV_LFU_SCALAR 102:39
`define BV_LFU_BASE 113:103
`define BV_LFU_EWL 115:114
`define BV_LFU_BODY 147:116
`define BV_LFU_MASKED 148
`define BV_LFU_V1 153:149
`define BV_LFU_V2 158:154
`define BV_LFU_OLD 163:159

// operand source select (low three bits, bank above)
`define BV_OPD_NONE 3'd0
`define BV_OPD_DIRECT 3'd1
`define BV_OPD_HOLD1 3'd2
`define BV_OPD_HOLD2 3'd3
`define BV_OPD_CROSS 3'd4
`define BV_OPD_HOLD3 3'd5
`define BV_OPD_BUF0 3'd6  // collector buffer, entry above
`define BV_OPD_BUF1 3'd7

// lane-specific operands of one class at its start
`define BV_LXOP_W 72
`define BV_LXOP_MASK 7:0
`define BV_LXOP_X1 39:8
`define BV_LXOP_X2 71:40

// lane-specific central write word
`define BV_LCW_W 72
`define BV_LCW_DATA 63:0
`define BV_LCW_STRB 71:64

// lane-specific routed write word, one per lane class
`define BV_LXW_W 129
`define BV_LXW_DATA 63:0
`define BV_LXW_NEW 127:64
`define BV_LXW_EN 128

// command layout
`define BV_LCMD_RD_LSB 0
`define BV_LCMD_WR_LSB (`BV_LCMD_RD_LSB + 4 * `BV_LRD_W)
`define BV_LCMD_FU_LSB (`BV_LCMD_WR_LSB + 4 * `BV_LWR_W)
`define BV_LCMD_COMMON_W (`BV_LCMD_FU_LSB + `BV_LANE_CLASSES * `BV_LFU_W)
`define BV_LCMD_XOP_LSB `BV_LCMD_COMMON_W
`define BV_LCMD_LDW_LSB (`BV_LCMD_XOP_LSB + `BV_LANE_CLASSES * `BV_LXOP_W)
`define BV_LCMD_PMW_LSB (`BV_LCMD_LDW_LSB + `BV_LCW_W)
`define BV_LCMD_XWR_LSB (`BV_LCMD_PMW_LSB + `BV_LCW_W)
`define BV_LCMD_SPEC_W (`BV_LANE_CLASSES * `BV_LXOP_W + 2 * `BV_LCW_W + `BV_LANE_CLASSES * `BV_LXW_W)
`define BV_LCMD_W 1355

// lane return, per class: narrow result, mask bits, active elements, vxsat
`define BV_LRET_CLS_W 49
`define BV_LRET_BANK_LSB 0
`define BV_LRET_CLS_LSB 256
`define BV_LRET_FFLAGS_LSB (`BV_LRET_CLS_LSB + `BV_LANE_CLASSES * `BV_LRET_CLS_W)
`define BV_LRET_FDIV_FLAGS_LSB (`BV_LRET_FFLAGS_LSB + 5)
`define BV_LRET_W 413

// OVERLAP RULES OF A SOURCE AGAINST THE DESTINATION
`define BV_OV_NONE 2'd0
`define BV_OV_WIDEN 2'd1
`define BV_OV_LOW 2'd2
`define BV_OV_FORBID 2'd3

// DECODED FEATURE GROUPS
`define BV_FEAT_NONE 4'd0
`define BV_FEAT_GATHER 4'd1
`define BV_FEAT_SLIDE 4'd2
`define BV_FEAT_COMPRESS 4'd3
`define BV_FEAT_IOTA 4'd4
`define BV_FEAT_FP_REDUCTION 4'd5
`define BV_FEAT_STRIDED 4'd6
`define BV_FEAT_INDEXED 4'd7
`define BV_FEAT_SEGMENT 4'd8
`define BV_FEAT_FAULT_FIRST 4'd9

`endif
