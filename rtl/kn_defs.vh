// Kennet-FMI shared widths, fields, codes and encodings
`ifndef KN_DEFS_VH
`define KN_DEFS_VH

// Index arithmetic
`define KN_ROW_W 40
`define KN_IVL_W 120
`define KN_IVL_K 39:0
`define KN_IVL_L 79:40
`define KN_IVL_S 119:80
`define KN_SYM_W 2
`define KN_KMER_LEN 12
`define KN_KMER_W 24

// Symbol codes; the complement of c is 3 - c
`define KN_SYM_A 2'd0
`define KN_SYM_C 2'd1
`define KN_SYM_G 2'd2
`define KN_SYM_T 2'd3

// Bucket line (64 bytes, 128 rows)
`define KN_BUCKET_ROWS 128
`define KN_BUCKET_OFS_W 7
`define KN_BKT_COUNT_A 39:0
`define KN_BKT_COUNT_C 79:40
`define KN_BKT_COUNT_G 119:80
`define KN_BKT_COUNT_T 159:120
`define KN_BKT_SYM_LO 160
`define KN_BKT_SYM 415:160
`define KN_BKT_RSVD 511:416

// 12-mer table entry (16 bytes, four to a line)
`define KN_KENT_W 128
`define KN_KENT_K 39:0
`define KN_KENT_L 79:40
`define KN_KENT_S 119:80
`define KN_KENT_RSVD 127:120

// Suffix-array samples
`define KN_SAMPLE_W 40
`define KN_SAMPLE_BYTES 5
`define KN_SSHIFT_W 3

// DRAM ports
`define KN_MEM_ADDR_W 40
`define KN_MEM_DATA_W 512
`define KN_LINE_W 34
`define KN_MEM_ID_W 8
`define KN_PORTS 4

// Places that one cycle's lookup picks can take on one port: a pick of each
// cache bank and the aged step, each up to two places
`define KN_PICK_PLACES 6
`define KN_PICK_PLACES_W 3

// Port of a line: XOR fold of its 34-bit line address in 2-bit groups
`define KN_PORT_FOLD(line) ( \
    (line[1:0]) ^ (line[3:2]) ^ (line[5:4]) ^ (line[7:6]) ^ \
    (line[9:8]) ^ (line[11:10]) ^ (line[13:12]) ^ (line[15:14]) ^ (line[17:16]) ^ \
    (line[19:18]) ^ (line[21:20]) ^ (line[23:22]) ^ (line[25:24]) ^ (line[27:26]) ^ \
    (line[29:28]) ^ (line[31:30]) ^ (line[33:32]))

// Memory request tag, routed back to the requesting cluster
`define KN_MTAG_W 13
`define KN_MTAG_KIND 12:11
`define KN_MTAG_KIND_LO 11
`define KN_MTAG_INDEX 10:0
`define KN_MTAG_MSHR 2'd0
`define KN_MTAG_DIRECT 2'd1
`define KN_MTAG_KMER 2'd2
`define KN_MTAG_SAMPLE 2'd3

// Memory response error codes
`define KN_MERR_W 2
`define KN_MERR_OK 2'd0
`define KN_MERR_SLVERR 2'd1
`define KN_MERR_FORMAT 2'd2

// Host side
`define KN_HOST_ADDR_W 64
`define KN_HOST_DATA_W 256
`define KN_HOST_STRB_W 32
`define KN_HOST_ID_W 8
`define KN_AXIL_ADDR_W 16
`define KN_AXIL_DATA_W 32

// Rings, batches, reads
`define KN_RINGS 16
`define KN_RING_W 4
`define KN_RIDX_W 16
`define KN_SIZE_LOG2_W 4
`define KN_EPOCH_W 7
`define KN_READ_IDX_W 12
`define KN_READ_CNT_W 13
`define KN_MAX_READS 4096
`define KN_MAX_LEN 320
`define KN_LEN_W 9
`define KN_READ_STRIDE 320
`define KN_READ_WORDS 10
`define KN_WORD_BASES 32
`define KN_WORD_W 64
`define KN_WORD_IDX_W 4
`define KN_MINLEN_W 9
`define KN_CAP_W 10
`define KN_TAG_W 64

// Re-seeding: length 0 (off) or 1 to 320, width 1 to 65,535, and the
// minimum interval size m of a search, up to width + 1
`define KN_RESEED_LEN_W 9
`define KN_RESEED_WIDTH_W 16
`define KN_MIN_SIZE_W 17
`define KN_RESEED_DEPTH 4

// Job types
`define KN_JOB_W 2
`define KN_JOB_BYTE_W 8
`define KN_JOB_COUNT 2'd0
`define KN_JOB_SMEM 2'd1
`define KN_JOB_LOCATE 2'd2

// Descriptor (64 bytes); bit ranges within the 512-bit little-endian image
`define KN_DESC_W 512
`define KN_DESC_TYPE 7:0
`define KN_DESC_RSVD0 15:8
`define KN_DESC_MINLEN 31:16
`define KN_DESC_COUNT 47:32
`define KN_DESC_CAP 63:48
`define KN_DESC_READ_ADDR 127:64
`define KN_DESC_LEN_ADDR 191:128
`define KN_DESC_RES_ADDR 255:192
`define KN_DESC_RES_SIZE 287:256
`define KN_DESC_RESEED_LEN 303:288
`define KN_DESC_RESEED_WIDTH 319:304
`define KN_DESC_TAG 383:320
`define KN_DESC_RSVD2 511:384

// Read status codes (summary byte 15, completion status)
`define KN_STATUS_W 8
`define KN_ST_OK 8'h00
`define KN_ST_N_IN_PATTERN 8'h01
`define KN_ST_LENGTH_ERROR 8'h02
`define KN_ST_MEM_ERROR 8'h03
`define KN_ST_FORMAT_ERROR 8'h04
`define KN_ST_HOST_ERROR 8'h05
`define KN_ST_ABORTED 8'h06
`define KN_ST_DESC_FAULT 8'h07
`define KN_ST_WRITE_ERROR 8'h08
`define KN_ST_RING_FAULT 8'h09

// Summary flags (summary byte 14)
`define KN_FLAG_W 8
`define KN_FLAG_LIST_OVERFLOW 0
`define KN_FLAG_RESULT_OVERFLOW 1
`define KN_FLAG_CAPPED 2
`define KN_FLAG_RESEED_OVERFLOW 3

// Result area entries
`define KN_SUMMARY_BYTES 16
`define KN_SUMMARY_W 128
`define KN_RECORD_BYTES 32
`define KN_RECORD_W 256
`define KN_CPL_BYTES 32
`define KN_REC_TYPE_SMEM 8'h01
`define KN_REC_TYPE_POS 8'h02

// Summary message into the result writer: {flags, status, payload}
`define KN_SUM_PAYLOAD_W 120

// Record stream index of a 32-byte record within its batch
`define KN_REC_IDX_W 27

// SMEM record fields
`define KN_SREC_K 39:0
`define KN_SREC_L 79:40
`define KN_SREC_S 119:80
`define KN_SREC_TYPE 127:120
`define KN_SREC_READ 143:128
`define KN_SREC_START 159:144
`define KN_SREC_END 175:160
`define KN_SREC_POSITIONS 191:176
`define KN_SREC_FLAGS 199:192
`define KN_SREC_FLAG_CAPPED 2
`define KN_SREC_FLAG_RESEED 3

// Position record fields
`define KN_POS_OFFSET 39:0
`define KN_POS_CONTIG 79:64
`define KN_POS_STRAND 87:80
`define KN_POS_FLAGS 95:88
`define KN_POS_STATUS 103:96
`define KN_POS_OCC 119:104
`define KN_POS_TYPE 127:120
`define KN_POS_READ 143:128
`define KN_POS_SA 183:144
`define KN_POS_FLAG_BOUNDARY 0

// Locate work: positions of one SMEM, 1 to 1,023
`define KN_LOC_COUNT_W 10

// Contig table
`define KN_CONTIG_IDX_W 14
`define KN_CONTIG_LEVELS 14

// Counters: eight 64-bit event counts, each advanced by up to 15 a cycle
`define KN_COUNTERS 8
`define KN_CNT_INC_W 4
`define KN_CNT_DESC 0
`define KN_CNT_READS 1
`define KN_CNT_STEPS 2
`define KN_CNT_LOOKUPS 3
`define KN_CNT_HITS 4
`define KN_CNT_DRAM 5
`define KN_CNT_DIRECT 6
`define KN_CNT_POSITIONS 7

// Register map (byte addresses)
`define KN_REG_ID 16'h0000
`define KN_REG_VERSION 16'h0004
`define KN_REG_CONTROL 16'h0008
`define KN_REG_STATUS 16'h000C
`define KN_REG_IRQ_STATUS 16'h0010
`define KN_REG_IRQ_ENABLE 16'h0014
`define KN_REG_PARAM0 16'h0018
`define KN_REG_PARAM1 16'h001C
`define KN_REG_BUCKET_BASE_LO 16'h0100
`define KN_REG_BUCKET_BASE_HI 16'h0104
`define KN_REG_SAMPLE_BASE_LO 16'h0108
`define KN_REG_SAMPLE_BASE_HI 16'h010C
`define KN_REG_KMER_BASE_LO 16'h0110
`define KN_REG_KMER_BASE_HI 16'h0114
`define KN_REG_PRIMARY_LO 16'h0118
`define KN_REG_PRIMARY_HI 16'h011C
`define KN_REG_COUNT_A_LO 16'h0120
`define KN_REG_COUNT_A_HI 16'h0124
`define KN_REG_COUNT_C_LO 16'h0128
`define KN_REG_COUNT_C_HI 16'h012C
`define KN_REG_COUNT_G_LO 16'h0130
`define KN_REG_COUNT_G_HI 16'h0134
`define KN_REG_COUNT_T_LO 16'h0138
`define KN_REG_COUNT_T_HI 16'h013C
`define KN_REG_TEXT_LEN_LO 16'h0140
`define KN_REG_TEXT_LEN_HI 16'h0144
`define KN_REG_FWD_LEN_LO 16'h0148
`define KN_REG_FWD_LEN_HI 16'h014C
`define KN_REG_SAMPLE_SHIFT 16'h0150
`define KN_REG_CONTIG_COUNT 16'h0154
`define KN_REG_CONTIG_INDEX 16'h0158
`define KN_REG_CONTIG_START_LO 16'h015C
`define KN_REG_CONTIG_START_HI 16'h0160
`define KN_REG_COUNTER_BASE 16'h0200
`define KN_REG_RING_BASE 16'h1000
`define KN_REG_RING_STRIDE 16'h0040

// Per-ring register offsets
`define KN_RREG_BASE_LO 6'h00
`define KN_RREG_BASE_HI 6'h04
`define KN_RREG_SIZE 6'h08
`define KN_RREG_PROD 6'h0C
`define KN_RREG_CONS 6'h10
`define KN_RREG_CPL_BASE_LO 6'h14
`define KN_RREG_CPL_BASE_HI 6'h18
`define KN_RREG_CPL_SIZE 6'h1C
`define KN_RREG_CPL_PROD 6'h20
`define KN_RREG_CPL_CONS 6'h24
`define KN_RREG_WIN_BASE_LO 6'h28
`define KN_RREG_WIN_BASE_HI 6'h2C
`define KN_RREG_WIN_LIMIT_LO 6'h30
`define KN_RREG_WIN_LIMIT_HI 6'h34
`define KN_RREG_CONTROL 6'h38
`define KN_RREG_STATUS 6'h3C

// Register values
`define KN_ID_VALUE 32'h4B464D49
`define KN_VERSION_VALUE 32'h0001_0100

// AXI response codes
`define KN_RESP_OKAY 2'b00
`define KN_RESP_SLVERR 2'b10
`define KN_RESP_DECERR 2'b11

`endif
