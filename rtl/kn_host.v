// Register file: AXI4-Lite slave, index and ring registers, interrupt
//
// One write and one read are held at a time. A write runs once both its
// address and data have arrived, in either order, and a read runs in a cycle
// with no write, so every register sees one access at a time. Read data is
// registered one cycle after the address is taken, which keeps the wide read
// multiplexer off the output.
`include "kn_defs.vh"

module kn_host #(
    parameter CLUSTERS   = 4,
    parameter CONTEXTS   = 512,
    parameter LIST_DEPTH = 64,
    parameter LINES      = 1024,
    parameter MSHRS      = 64,
    parameter PORT_IDS   = 256,
    parameter WALKS      = 512,
    parameter EPOCHS     = 128,
    parameter CONTIGS    = 16384,
    parameter COUNTERS   = `KN_COUNTERS
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    // AXI4-Lite slave
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [          `KN_AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  wire [                          2:0] s_axil_awprot,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    input  wire [          `KN_AXIL_DATA_W-1:0] s_axil_wdata,
    input  wire [                          3:0] s_axil_wstrb,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    output wire [                          1:0] s_axil_bresp,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    input  wire [          `KN_AXIL_ADDR_W-1:0] s_axil_araddr,
    input  wire [                          2:0] s_axil_arprot,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    output wire [          `KN_AXIL_DATA_W-1:0] s_axil_rdata,
    output wire [                          1:0] s_axil_rresp,
    // index registers
    output wire [           `KN_MEM_ADDR_W-1:0] cfg_bucket_base,
    output wire [           `KN_MEM_ADDR_W-1:0] cfg_sample_base,
    output wire [           `KN_MEM_ADDR_W-1:0] cfg_kmer_base,
    output wire [                `KN_ROW_W-1:0] cfg_primary,
    output wire [              4*`KN_ROW_W-1:0] cfg_c_count,
    output wire [                `KN_ROW_W-1:0] cfg_text_len,
    output wire [                `KN_ROW_W-1:0] cfg_fwd_len,
    output wire [             `KN_SSHIFT_W-1:0] cfg_sample_shift,
    output wire [        $clog2(CONTIGS+1)-1:0] cfg_contig_count,
    output wire                                 cfg_invalidate,
    output wire                                 contig_wr_valid,
    output wire [          $clog2(CONTIGS)-1:0] contig_wr_index,
    output wire [                `KN_ROW_W-1:0] contig_wr_start,
    // ring registers
    output wire [                `KN_RINGS-1:0] ring_enable,
    output wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] ring_base,
    output wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] ring_size_log2,
    output wire [     `KN_RINGS*`KN_RIDX_W-1:0] ring_prod,
    output wire [                `KN_RINGS-1:0] ring_doorbell,
    output wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] cpl_base,
    output wire [`KN_RINGS*`KN_SIZE_LOG2_W-1:0] cpl_size_log2,
    output wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_cons,
    output wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_base,
    output wire [`KN_RINGS*`KN_HOST_ADDR_W-1:0] win_limit,
    output wire [                `KN_RINGS-1:0] ring_abort_req,
    output wire [                `KN_RINGS-1:0] ring_clear,
    input  wire [     `KN_RINGS*`KN_RIDX_W-1:0] ring_cons,
    input  wire [     `KN_RINGS*`KN_RIDX_W-1:0] cpl_prod,
    input  wire [                `KN_RINGS-1:0] ring_busy,
    input  wire [                `KN_RINGS-1:0] ring_abort_active,
    input  wire [                `KN_RINGS-1:0] ring_abort_done,
    input  wire [                `KN_RINGS-1:0] ring_fault,
    input  wire [   `KN_RINGS*`KN_STATUS_W-1:0] ring_error,
    // interrupt sources, one pulse per event
    input  wire [                `KN_RINGS-1:0] irq_cpl_event,
    input  wire [                `KN_RINGS-1:0] irq_err_event,
    output wire                                 irq,
    // engine state and counters
    input  wire                                 engine_idle,
    input  wire [   COUNTERS*`KN_CNT_INC_W-1:0] count_inc,
    output wire                                 counter_clear
);

  localparam RINGS = `KN_RINGS;
  localparam CONTIG_COUNT_W = $clog2(CONTIGS + 1);
  localparam CONTIG_INDEX_W = $clog2(CONTIGS);
  localparam ADDR_W = `KN_AXIL_ADDR_W;
  localparam DATA_W = `KN_AXIL_DATA_W;

  // Parameter words
  localparam integer LOG_CONTEXTS = $clog2(CONTEXTS);
  localparam integer LOG_LIST_DEPTH = $clog2(LIST_DEPTH);
  localparam integer LOG_MSHRS = $clog2(MSHRS);
  localparam integer LOG_PORT_IDS = $clog2(PORT_IDS);
  localparam integer LOG_WALKS = $clog2(WALKS);
  localparam integer LOG_EPOCHS = $clog2(EPOCHS);
  localparam integer CLUSTER_COUNT = CLUSTERS;
  localparam integer LOG_LINES = $clog2(LINES);
  localparam integer LOG_CONTIGS = $clog2(CONTIGS);
  localparam [31:0] PARAM0_VALUE = (CLUSTER_COUNT << 24) | (LOG_EPOCHS << 20) |
      (LOG_WALKS << 16) | (LOG_PORT_IDS << 12) | (LOG_MSHRS << 8) | (LOG_LIST_DEPTH << 4) |
      LOG_CONTEXTS;
  localparam [31:0] PARAM1_VALUE = (LOG_CONTIGS << 4) | LOG_LINES;

  // Address regions
  localparam [ADDR_W-1:0] INDEX_FIRST = `KN_REG_BUCKET_BASE_LO;
  localparam [ADDR_W-1:0] INDEX_LAST = `KN_REG_CONTIG_START_HI;

  // Byte-lane merge of a partial write
  function [31:0] merge;
    input [31:0] old_value;
    input [31:0] new_value;
    input [3:0] strobe;
    integer lane;
    begin
      merge = old_value;
      for (lane = 0; lane < 4; lane = lane + 1) begin
        merge[8*lane+:8] = strobe[lane] ? new_value[8*lane+:8] : old_value[8*lane+:8];
      end
    end
  endfunction

  function [15:0] merge16;
    input [15:0] old_value;
    input [15:0] data;
    input [1:0] strobe;
    begin
      merge16[7:0]  = strobe[0] ? data[7:0] : old_value[7:0];
      merge16[15:8] = strobe[1] ? data[15:8] : old_value[15:8];
    end
  endfunction

  function [31:0] lane_mask;
    input [3:0] strobe;
    begin
      lane_mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
    end
  endfunction

  // Port enable, low in reset and high from the first cycle after it
  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) live_reg <= 1'b0;
    else live_reg <= 1'b1;
  end

  // Write address and data holding
  reg               aw_held_reg;
  reg  [ADDR_W-1:0] aw_addr_reg;
  reg               w_held_reg;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [       3:0] w_strb_reg;
  reg               b_valid_reg;
  reg  [       1:0] b_resp_reg;

  // Read address and data
  reg               ar_held_reg;
  reg  [ADDR_W-1:0] ar_addr_reg;
  reg               r_valid_reg;
  reg  [DATA_W-1:0] r_data_reg;

  wire              aw_take = s_axil_awvalid && s_axil_awready;
  wire              w_take = s_axil_wvalid && s_axil_wready;
  wire              ar_take = s_axil_arvalid && s_axil_arready;
  wire              write_go = aw_held_reg && w_held_reg && !b_valid_reg;
  wire              read_go = ar_held_reg && !r_valid_reg && !write_go;

  // The handshake outputs are gated by rst_n as well, so that they are low
  // from the first cycle of a reset and not only from its first clock edge.
  assign s_axil_awready = rst_n && live_reg && !aw_held_reg;
  assign s_axil_wready  = rst_n && live_reg && !w_held_reg;
  assign s_axil_bvalid  = rst_n && b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;
  assign s_axil_arready = rst_n && live_reg && !ar_held_reg;
  assign s_axil_rvalid  = rst_n && r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = `KN_RESP_OKAY;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      ar_held_reg <= 1'b0;
    end else begin
      if (aw_take) aw_held_reg <= 1'b1;
      else if (write_go) aw_held_reg <= 1'b0;
      if (w_take) w_held_reg <= 1'b1;
      else if (write_go) w_held_reg <= 1'b0;
      if (ar_take) ar_held_reg <= 1'b1;
      else if (read_go) ar_held_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (aw_take) aw_addr_reg <= s_axil_awaddr;
    if (w_take) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
    if (ar_take) ar_addr_reg <= s_axil_araddr;
  end

  // Ring registers
  reg [`KN_HOST_ADDR_W-1:0] ring_base_reg[0:RINGS-1];
  reg [`KN_SIZE_LOG2_W-1:0] ring_size_reg[0:RINGS-1];
  reg [`KN_RIDX_W-1:0] ring_prod_reg[0:RINGS-1];
  reg [`KN_HOST_ADDR_W-1:0] cpl_base_reg[0:RINGS-1];
  reg [`KN_SIZE_LOG2_W-1:0] cpl_size_reg[0:RINGS-1];
  reg [`KN_RIDX_W-1:0] cpl_cons_reg[0:RINGS-1];
  reg [`KN_HOST_ADDR_W-1:0] win_base_reg[0:RINGS-1];
  reg [`KN_HOST_ADDR_W-1:0] win_limit_reg[0:RINGS-1];
  reg [RINGS-1:0] ring_enable_reg;
  reg [RINGS-1:0] ring_abort_req_reg;
  reg [RINGS-1:0] ring_clear_reg;
  reg [RINGS-1:0] ring_doorbell_reg;

  // Write decode
  wire [ADDR_W-1:0] write_addr = {aw_addr_reg[ADDR_W-1:2], 2'b00};
  wire [3:0] write_ring = aw_addr_reg[9:6];
  wire [5:0] write_offset = {aw_addr_reg[5:2], 2'b00};
  wire write_ring_space = (aw_addr_reg[15:10] == 6'b000100);
  wire write_index_space = (write_addr >= INDEX_FIRST) && (write_addr <= INDEX_LAST);
  wire [31:0] write_mask = lane_mask(w_strb_reg);

  reg write_ring_config;
  always @* begin
    case (write_offset)
      `KN_RREG_BASE_LO, `KN_RREG_BASE_HI, `KN_RREG_SIZE, `KN_RREG_CPL_BASE_LO,
      `KN_RREG_CPL_BASE_HI, `KN_RREG_CPL_SIZE, `KN_RREG_WIN_BASE_LO, `KN_RREG_WIN_BASE_HI,
      `KN_RREG_WIN_LIMIT_LO, `KN_RREG_WIN_LIMIT_HI:
      write_ring_config = 1'b1;
      default: write_ring_config = 1'b0;
    endcase
  end

  wire ring_quiet = !ring_enable_reg[write_ring] && !ring_busy[write_ring];
  wire clear_request = (write_offset == `KN_RREG_STATUS) && w_strb_reg[3] && w_data_reg[31];

  // Refused writes: index while running, ring setup or CLEAR on a live ring
  wire write_refused = write_index_space ? !engine_idle :
      write_ring_space ? ((write_ring_config || clear_request) && !ring_quiet) : 1'b0;
  wire write_apply = write_go && !write_refused;
  wire global_write = write_apply && !write_ring_space;
  wire ring_write = write_apply && write_ring_space;

  always @(posedge clk) begin
    if (!rst_n) begin
      b_valid_reg <= 1'b0;
      b_resp_reg  <= `KN_RESP_OKAY;
    end else if (write_go) begin
      b_valid_reg <= 1'b1;
      b_resp_reg  <= write_refused ? `KN_RESP_SLVERR : `KN_RESP_OKAY;
    end else if (s_axil_bready) begin
      b_valid_reg <= 1'b0;
    end
  end

  // Index registers
  reg  [`KN_MEM_ADDR_W-1:0] bucket_base_reg;
  reg  [`KN_MEM_ADDR_W-1:0] sample_base_reg;
  reg  [`KN_MEM_ADDR_W-1:0] kmer_base_reg;
  reg  [     `KN_ROW_W-1:0] primary_reg;
  reg  [     `KN_ROW_W-1:0] c_count_reg                                     [0:3];
  reg  [     `KN_ROW_W-1:0] text_len_reg;
  reg  [     `KN_ROW_W-1:0] fwd_len_reg;
  reg  [  `KN_SSHIFT_W-1:0] sample_shift_reg;
  reg  [CONTIG_COUNT_W-1:0] contig_count_reg;
  reg  [CONTIG_INDEX_W-1:0] contig_index_reg;
  reg  [              31:0] contig_start_lo_reg;
  reg  [               7:0] contig_start_hi_reg;
  reg                       invalidate_reg;
  reg                       contig_wr_valid_reg;
  reg  [CONTIG_INDEX_W-1:0] contig_wr_index_reg;
  reg  [     `KN_ROW_W-1:0] contig_wr_start_reg;

  // Global registers
  reg  [              31:0] irq_status_reg;
  reg  [              31:0] irq_enable_reg;
  reg                       counter_clear_reg;

  wire                      index_write = global_write && write_index_space;

  // Merge of a 40-bit register: LO takes bits 31:0, HI bits 39:32
  function [39:0] merge40;
    input [39:0] old_value;
    input high;
    input [31:0] data;
    input [3:0] strobe;
    begin
      if (high) begin
        merge40 = {strobe[0] ? data[7:0] : old_value[39:32], old_value[31:0]};
      end else begin
        merge40 = {old_value[39:32], merge(old_value[31:0], data, strobe)};
      end
    end
  endfunction

  wire write_high = write_addr[2];
  wire [15:0] contig_index_merged = merge16(
      {{(16 - CONTIG_INDEX_W) {1'b0}}, contig_index_reg}, w_data_reg[15:0], w_strb_reg[1:0]
  );
  wire [15:0] contig_count_merged = merge16(
      {{(16 - CONTIG_COUNT_W) {1'b0}}, contig_count_reg}, w_data_reg[15:0], w_strb_reg[1:0]
  );
  wire [7:0] contig_hi_merged = w_strb_reg[0] ? w_data_reg[7:0] : contig_start_hi_reg;
  wire [`KN_SSHIFT_W-1:0] shift_merged = w_strb_reg[0] ? w_data_reg[`KN_SSHIFT_W-1:0] :
      sample_shift_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bucket_base_reg     <= {`KN_MEM_ADDR_W{1'b0}};
      sample_base_reg     <= {`KN_MEM_ADDR_W{1'b0}};
      kmer_base_reg       <= {`KN_MEM_ADDR_W{1'b0}};
      primary_reg         <= {`KN_ROW_W{1'b0}};
      c_count_reg[0]      <= {`KN_ROW_W{1'b0}};
      c_count_reg[1]      <= {`KN_ROW_W{1'b0}};
      c_count_reg[2]      <= {`KN_ROW_W{1'b0}};
      c_count_reg[3]      <= {`KN_ROW_W{1'b0}};
      text_len_reg        <= {`KN_ROW_W{1'b0}};
      fwd_len_reg         <= {`KN_ROW_W{1'b0}};
      sample_shift_reg    <= {`KN_SSHIFT_W{1'b0}};
      contig_count_reg    <= {CONTIG_COUNT_W{1'b0}};
      contig_index_reg    <= {CONTIG_INDEX_W{1'b0}};
      contig_start_lo_reg <= 32'd0;
      contig_start_hi_reg <= 8'd0;
      invalidate_reg      <= 1'b0;
      contig_wr_valid_reg <= 1'b0;
    end else begin
      invalidate_reg      <= index_write;
      contig_wr_valid_reg <= 1'b0;
      if (index_write) begin
        case (write_addr)
          `KN_REG_BUCKET_BASE_LO, `KN_REG_BUCKET_BASE_HI:
          bucket_base_reg <= merge40(bucket_base_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_SAMPLE_BASE_LO, `KN_REG_SAMPLE_BASE_HI:
          sample_base_reg <= merge40(sample_base_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_KMER_BASE_LO, `KN_REG_KMER_BASE_HI:
          kmer_base_reg <= merge40(kmer_base_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_PRIMARY_LO, `KN_REG_PRIMARY_HI:
          primary_reg <= merge40(primary_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_COUNT_A_LO, `KN_REG_COUNT_A_HI:
          c_count_reg[0] <= merge40(c_count_reg[0], write_high, w_data_reg, w_strb_reg);
          `KN_REG_COUNT_C_LO, `KN_REG_COUNT_C_HI:
          c_count_reg[1] <= merge40(c_count_reg[1], write_high, w_data_reg, w_strb_reg);
          `KN_REG_COUNT_G_LO, `KN_REG_COUNT_G_HI:
          c_count_reg[2] <= merge40(c_count_reg[2], write_high, w_data_reg, w_strb_reg);
          `KN_REG_COUNT_T_LO, `KN_REG_COUNT_T_HI:
          c_count_reg[3] <= merge40(c_count_reg[3], write_high, w_data_reg, w_strb_reg);
          `KN_REG_TEXT_LEN_LO, `KN_REG_TEXT_LEN_HI:
          text_len_reg <= merge40(text_len_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_FWD_LEN_LO, `KN_REG_FWD_LEN_HI:
          fwd_len_reg <= merge40(fwd_len_reg, write_high, w_data_reg, w_strb_reg);
          `KN_REG_SAMPLE_SHIFT: sample_shift_reg <= shift_merged;
          `KN_REG_CONTIG_COUNT: contig_count_reg <= contig_count_merged[CONTIG_COUNT_W-1:0];
          `KN_REG_CONTIG_INDEX: contig_index_reg <= contig_index_merged[CONTIG_INDEX_W-1:0];
          `KN_REG_CONTIG_START_LO:
          contig_start_lo_reg <= merge(contig_start_lo_reg, w_data_reg, w_strb_reg);
          `KN_REG_CONTIG_START_HI: begin
            contig_start_hi_reg <= contig_hi_merged;
            contig_wr_valid_reg <= 1'b1;
            contig_wr_index_reg <= contig_index_reg;
            contig_wr_start_reg <= {contig_hi_merged, contig_start_lo_reg};
            contig_index_reg    <= contig_index_reg + 1'b1;
          end
          default: ;
        endcase
      end
    end
  end

  // Interrupt status: an event in the cycle of a clear wins
  wire [31:0] irq_events = {irq_err_event, irq_cpl_event};
  wire irq_status_write = global_write && (write_addr == `KN_REG_IRQ_STATUS);
  wire [31:0] irq_cleared = irq_status_write ? (w_data_reg & write_mask) : 32'd0;

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg    <= 32'd0;
      irq_enable_reg    <= 32'd0;
      counter_clear_reg <= 1'b0;
    end else begin
      irq_status_reg <= (irq_status_reg & ~irq_cleared) | irq_events;
      if (global_write && (write_addr == `KN_REG_IRQ_ENABLE))
        irq_enable_reg <= merge(irq_enable_reg, w_data_reg, w_strb_reg);
      counter_clear_reg <= global_write && (write_addr == `KN_REG_CONTROL) && w_strb_reg[0] &&
          w_data_reg[0];
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // 64-bit register halves
  function [63:0] merge64;
    input [63:0] old_value;
    input high;
    input [31:0] data;
    input [3:0] strobe;
    begin
      if (high) merge64 = {merge(old_value[63:32], data, strobe), old_value[31:0]};
      else merge64 = {old_value[63:32], merge(old_value[31:0], data, strobe)};
    end
  endfunction


  integer ring;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        ring_base_reg[ring] <= {`KN_HOST_ADDR_W{1'b0}};
        ring_size_reg[ring] <= {`KN_SIZE_LOG2_W{1'b0}};
        ring_prod_reg[ring] <= {`KN_RIDX_W{1'b0}};
        cpl_base_reg[ring]  <= {`KN_HOST_ADDR_W{1'b0}};
        cpl_size_reg[ring]  <= {`KN_SIZE_LOG2_W{1'b0}};
        cpl_cons_reg[ring]  <= {`KN_RIDX_W{1'b0}};
        win_base_reg[ring]  <= {`KN_HOST_ADDR_W{1'b0}};
        win_limit_reg[ring] <= {`KN_HOST_ADDR_W{1'b0}};
      end
      ring_enable_reg    <= {RINGS{1'b0}};
      ring_abort_req_reg <= {RINGS{1'b0}};
      ring_clear_reg     <= {RINGS{1'b0}};
      ring_doorbell_reg  <= {RINGS{1'b0}};
    end else begin
      ring_abort_req_reg <= {RINGS{1'b0}};
      ring_clear_reg     <= {RINGS{1'b0}};
      ring_doorbell_reg  <= {RINGS{1'b0}};
      if (ring_write) begin
        case (write_offset)
          `KN_RREG_BASE_LO, `KN_RREG_BASE_HI:
          ring_base_reg[write_ring] <= merge64(
              ring_base_reg[write_ring], write_high, w_data_reg, w_strb_reg
          );
          `KN_RREG_SIZE: begin
            if (w_strb_reg[0]) ring_size_reg[write_ring] <= w_data_reg[`KN_SIZE_LOG2_W-1:0];
          end
          // A doorbell is a write that enables a byte of PROD
          `KN_RREG_PROD: begin
            ring_prod_reg[write_ring] <=
                merge16(ring_prod_reg[write_ring], w_data_reg[15:0], w_strb_reg[1:0]);
            ring_doorbell_reg[write_ring] <= |w_strb_reg[1:0];
          end
          `KN_RREG_CPL_BASE_LO, `KN_RREG_CPL_BASE_HI:
          cpl_base_reg[write_ring] <= merge64(
              cpl_base_reg[write_ring], write_addr[3], w_data_reg, w_strb_reg
          );
          `KN_RREG_CPL_SIZE: begin
            if (w_strb_reg[0]) cpl_size_reg[write_ring] <= w_data_reg[`KN_SIZE_LOG2_W-1:0];
          end
          `KN_RREG_CPL_CONS: begin
            cpl_cons_reg[write_ring] <=
                merge16(cpl_cons_reg[write_ring], w_data_reg[15:0], w_strb_reg[1:0]);
          end
          `KN_RREG_WIN_BASE_LO, `KN_RREG_WIN_BASE_HI:
          win_base_reg[write_ring] <= merge64(
              win_base_reg[write_ring], write_high, w_data_reg, w_strb_reg
          );
          `KN_RREG_WIN_LIMIT_LO, `KN_RREG_WIN_LIMIT_HI:
          win_limit_reg[write_ring] <= merge64(
              win_limit_reg[write_ring], write_high, w_data_reg, w_strb_reg
          );
          `KN_RREG_CONTROL: begin
            if (w_strb_reg[0]) begin
              ring_enable_reg[write_ring]    <= w_data_reg[0];
              ring_abort_req_reg[write_ring] <= w_data_reg[1];
            end
          end
          `KN_RREG_STATUS: begin
            if (clear_request) begin
              ring_clear_reg[write_ring] <= 1'b1;
              ring_prod_reg[write_ring]  <= {`KN_RIDX_W{1'b0}};
              cpl_cons_reg[write_ring]   <= {`KN_RIDX_W{1'b0}};
            end
          end
          default: ;
        endcase
      end
    end
  end

  // Counters: 64 bits each, kept as a low word, a carry out of it not yet
  // added, and a high word. The increment is registered on entry, and the
  // carry is added one cycle later, so no add is wider than 32 bits. Reading
  // LO returns the low word and latches the high word plus the pending carry,
  // which together are exactly the count of that cycle.
  localparam INC_W = `KN_CNT_INC_W;

  reg [INC_W-1:0] increment_reg[0:COUNTERS-1];
  reg [31:0] counter_low_reg[0:COUNTERS-1];
  reg counter_carry_reg[0:COUNTERS-1];
  reg [31:0] counter_high_reg[0:COUNTERS-1];
  reg [31:0] counter_latched_reg[0:COUNTERS-1];
  wire [2:0] read_counter = ar_addr_reg[5:3];
  wire read_counter_space = (ar_addr_reg[15:6] == 10'b0000_0010_00);
  wire read_counter_low = read_go && read_counter_space && !ar_addr_reg[2];

  // Low-word sums and carried high words
  reg [32:0] low_sum[0:COUNTERS-1];
  reg [31:0] high_sum[0:COUNTERS-1];
  integer counter;

  always @* begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      low_sum[counter] = {1'b0, counter_low_reg[counter]} +
          {{(33 - INC_W) {1'b0}}, increment_reg[counter]};
      high_sum[counter] = counter_high_reg[counter] + {31'd0, counter_carry_reg[counter]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        increment_reg[counter]       <= {INC_W{1'b0}};
        counter_low_reg[counter]     <= 32'd0;
        counter_carry_reg[counter]   <= 1'b0;
        counter_high_reg[counter]    <= 32'd0;
        counter_latched_reg[counter] <= 32'd0;
      end
    end else begin
      for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
        // The clear drops the increment on the port and the one registered
        if (counter_clear_reg) begin
          increment_reg[counter]     <= {INC_W{1'b0}};
          counter_low_reg[counter]   <= 32'd0;
          counter_carry_reg[counter] <= 1'b0;
          counter_high_reg[counter]  <= 32'd0;
        end else begin
          increment_reg[counter]     <= count_inc[counter*INC_W+:INC_W];
          counter_low_reg[counter]   <= low_sum[counter][31:0];
          counter_carry_reg[counter] <= low_sum[counter][32];
          counter_high_reg[counter]  <= high_sum[counter];
        end
        if (read_counter_low && (read_counter == counter[2:0]))
          counter_latched_reg[counter] <= high_sum[counter];
      end
    end
  end

  // Read multiplexer
  wire [ADDR_W-1:0] read_addr = {ar_addr_reg[ADDR_W-1:2], 2'b00};
  wire [       3:0] read_ring = ar_addr_reg[9:6];
  wire [       5:0] read_offset = {ar_addr_reg[5:2], 2'b00};
  wire              read_ring_space = (ar_addr_reg[15:10] == 6'b000100);

  reg  [      31:0] global_value;
  reg  [      31:0] ring_value;

  always @* begin
    case (read_addr)
      `KN_REG_ID: global_value = `KN_ID_VALUE;
      `KN_REG_VERSION: global_value = `KN_VERSION_VALUE;
      `KN_REG_STATUS: global_value = {31'd0, engine_idle};
      `KN_REG_IRQ_STATUS: global_value = irq_status_reg;
      `KN_REG_IRQ_ENABLE: global_value = irq_enable_reg;
      `KN_REG_PARAM0: global_value = PARAM0_VALUE;
      `KN_REG_PARAM1: global_value = PARAM1_VALUE;
      `KN_REG_BUCKET_BASE_LO: global_value = bucket_base_reg[31:0];
      `KN_REG_BUCKET_BASE_HI: global_value = {24'd0, bucket_base_reg[39:32]};
      `KN_REG_SAMPLE_BASE_LO: global_value = sample_base_reg[31:0];
      `KN_REG_SAMPLE_BASE_HI: global_value = {24'd0, sample_base_reg[39:32]};
      `KN_REG_KMER_BASE_LO: global_value = kmer_base_reg[31:0];
      `KN_REG_KMER_BASE_HI: global_value = {24'd0, kmer_base_reg[39:32]};
      `KN_REG_PRIMARY_LO: global_value = primary_reg[31:0];
      `KN_REG_PRIMARY_HI: global_value = {24'd0, primary_reg[39:32]};
      `KN_REG_COUNT_A_LO: global_value = c_count_reg[0][31:0];
      `KN_REG_COUNT_A_HI: global_value = {24'd0, c_count_reg[0][39:32]};
      `KN_REG_COUNT_C_LO: global_value = c_count_reg[1][31:0];
      `KN_REG_COUNT_C_HI: global_value = {24'd0, c_count_reg[1][39:32]};
      `KN_REG_COUNT_G_LO: global_value = c_count_reg[2][31:0];
      `KN_REG_COUNT_G_HI: global_value = {24'd0, c_count_reg[2][39:32]};
      `KN_REG_COUNT_T_LO: global_value = c_count_reg[3][31:0];
      `KN_REG_COUNT_T_HI: global_value = {24'd0, c_count_reg[3][39:32]};
      `KN_REG_TEXT_LEN_LO: global_value = text_len_reg[31:0];
      `KN_REG_TEXT_LEN_HI: global_value = {24'd0, text_len_reg[39:32]};
      `KN_REG_FWD_LEN_LO: global_value = fwd_len_reg[31:0];
      `KN_REG_FWD_LEN_HI: global_value = {24'd0, fwd_len_reg[39:32]};
      `KN_REG_SAMPLE_SHIFT: global_value = {29'd0, sample_shift_reg};
      `KN_REG_CONTIG_COUNT: global_value = {{(32 - CONTIG_COUNT_W) {1'b0}}, contig_count_reg};
      `KN_REG_CONTIG_INDEX: global_value = {{(32 - CONTIG_INDEX_W) {1'b0}}, contig_index_reg};
      `KN_REG_CONTIG_START_LO: global_value = contig_start_lo_reg;
      `KN_REG_CONTIG_START_HI: global_value = {24'd0, contig_start_hi_reg};
      default: begin
        if (read_counter_space) begin
          global_value = ar_addr_reg[2] ? counter_latched_reg[read_counter] :
              counter_low_reg[read_counter];
        end else begin
          global_value = 32'd0;
        end
      end
    endcase
  end

  wire [`KN_STATUS_W-1:0] read_ring_error = ring_error[read_ring*`KN_STATUS_W+:`KN_STATUS_W];

  always @* begin
    case (read_offset)
      `KN_RREG_BASE_LO: ring_value = ring_base_reg[read_ring][31:0];
      `KN_RREG_BASE_HI: ring_value = ring_base_reg[read_ring][63:32];
      `KN_RREG_SIZE: ring_value = {28'd0, ring_size_reg[read_ring]};
      `KN_RREG_PROD: ring_value = {16'd0, ring_prod_reg[read_ring]};
      `KN_RREG_CONS: ring_value = {16'd0, ring_cons[read_ring*`KN_RIDX_W+:`KN_RIDX_W]};
      `KN_RREG_CPL_BASE_LO: ring_value = cpl_base_reg[read_ring][31:0];
      `KN_RREG_CPL_BASE_HI: ring_value = cpl_base_reg[read_ring][63:32];
      `KN_RREG_CPL_SIZE: ring_value = {28'd0, cpl_size_reg[read_ring]};
      `KN_RREG_CPL_PROD: ring_value = {16'd0, cpl_prod[read_ring*`KN_RIDX_W+:`KN_RIDX_W]};
      `KN_RREG_CPL_CONS: ring_value = {16'd0, cpl_cons_reg[read_ring]};
      `KN_RREG_WIN_BASE_LO: ring_value = win_base_reg[read_ring][31:0];
      `KN_RREG_WIN_BASE_HI: ring_value = win_base_reg[read_ring][63:32];
      `KN_RREG_WIN_LIMIT_LO: ring_value = win_limit_reg[read_ring][31:0];
      `KN_RREG_WIN_LIMIT_HI: ring_value = win_limit_reg[read_ring][63:32];
      `KN_RREG_CONTROL:
      ring_value = {30'd0, ring_abort_active[read_ring], ring_enable_reg[read_ring]};
      `KN_RREG_STATUS:
      ring_value = {
        16'd0,
        read_ring_error,
        5'd0,
        ring_busy[read_ring],
        ring_fault[read_ring],
        ring_abort_done[read_ring]
      };
      default: ring_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (read_go) begin
      r_valid_reg <= 1'b1;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_go) r_data_reg <= read_ring_space ? ring_value : global_value;
  end

  // Outputs
  assign cfg_bucket_base  = bucket_base_reg;
  assign cfg_sample_base  = sample_base_reg;
  assign cfg_kmer_base    = kmer_base_reg;
  assign cfg_primary      = primary_reg;
  assign cfg_c_count      = {c_count_reg[3], c_count_reg[2], c_count_reg[1], c_count_reg[0]};
  assign cfg_text_len     = text_len_reg;
  assign cfg_fwd_len      = fwd_len_reg;
  assign cfg_sample_shift = sample_shift_reg;
  assign cfg_contig_count = contig_count_reg;
  assign cfg_invalidate   = invalidate_reg;
  assign contig_wr_valid  = contig_wr_valid_reg;
  assign contig_wr_index  = contig_wr_index_reg;
  assign contig_wr_start  = contig_wr_start_reg;
  assign counter_clear    = counter_clear_reg;
  assign ring_enable      = ring_enable_reg;
  assign ring_abort_req   = ring_abort_req_reg;
  assign ring_clear       = ring_clear_reg;
  assign ring_doorbell    = ring_doorbell_reg;

  genvar q;
  generate
    for (q = 0; q < RINGS; q = q + 1) begin : g_ring_out
      assign ring_base[q*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W]      = ring_base_reg[q];
      assign ring_size_log2[q*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W] = ring_size_reg[q];
      assign ring_prod[q*`KN_RIDX_W+:`KN_RIDX_W]                = ring_prod_reg[q];
      assign cpl_base[q*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W]       = cpl_base_reg[q];
      assign cpl_size_log2[q*`KN_SIZE_LOG2_W+:`KN_SIZE_LOG2_W]  = cpl_size_reg[q];
      assign cpl_cons[q*`KN_RIDX_W+:`KN_RIDX_W]                 = cpl_cons_reg[q];
      assign win_base[q*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W]       = win_base_reg[q];
      assign win_limit[q*`KN_HOST_ADDR_W+:`KN_HOST_ADDR_W]      = win_limit_reg[q];
    end
  endgenerate

  // Protection is ignored and accesses are 32-bit aligned
  wire unused_bits = |{
    s_axil_awprot,
    s_axil_arprot,
    aw_addr_reg[1:0],
    ar_addr_reg[1:0],
    contig_index_merged[15:CONTIG_INDEX_W],
    contig_count_merged[15:CONTIG_COUNT_W]
  };

endmodule
