// Configuration registers and static write guard

module ard_csr_cfg (
    input              clk,
    input              rst_n,
    input              apb_write,
    input              qos_wr_en,
    input              pwrite,
    input              apb_static,
    input      [ 11:2] paddr,
    input      [ 11:0] wr_addr,
    input      [ 31:0] pwdata,
    input      [  3:0] pstrb,
    input      [ 31:0] wr_data,
    input      [  3:0] wr_strb,
    output             cfg_refused,
    output reg [ 31:0] cfg_rd_word,
    output reg [ 31:0] qos_rd_word,
    input              traffic_idle,
    input              ecc_flush_busy,
    input              scrub_init_busy,
    input              csr_ecc_flush,
    input              csr_init_start,
    input              csr_quiesce_req,
    input              seq_running,
    input              seq_init_busy,
    input              seq_freq_busy,
    output reg [  1:0] csr_bank_org,
    output reg         csr_two_ranks,
    output reg [  1:0] csr_map,
    output reg         csr_bl32,
    output reg         csr_ecc_en,
    output reg [  4:0] csr_row_bits,
    output reg         csr_ref_per_bank,
    output reg [ 26:0] csr_ecc_base,
    output reg [  1:0] csr_page_policy,
    output reg [ 15:0] csr_page_timer,
    output reg [  5:0] csr_wr_hi,
    output reg [  5:0] csr_wr_lo,
    output reg [  7:0] csr_rank_group,
    output reg [  3:0] csr_ref_limit,
    output reg         csr_ref_en,
    output reg [ 15:0] csr_pd_idle,
    output reg [ 15:0] csr_sr_idle,
    output reg [ 11:0] csr_age_limit,
    output reg [  5:0] csr_mrw_count,
    output reg [ 15:0] csr_freq_timeout,
    output reg [ 15:0] csr_qos_class,
    output reg [ 63:0] csr_qos_max_rd,
    output reg [ 95:0] csr_qos_deadline,
    output reg [127:0] csr_qos_rate,
    output reg [ 63:0] csr_qos_depth
);

  // Only the register map and port count of the shared sets are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Reset values not given by the register map
  localparam [26:0] ECC_BASE_RESET = 27'h1C0_0000;
  localparam [15:0] PAGE_TIMER_RESET = 16'd64;
  localparam [11:0] QOS_DEADLINE_RESET = 12'd256;
  localparam [7:0] QOS_DEPTH_RESET = 8'd16;

  // Static configuration guard
  localparam [3:0] IDLE_HISTORY = 4'd8;
  localparam [31:0] CFG_DRAM_BITS = (32'd3 << ARD_CFG_BANK_ORG_LSB) | (32'd1 << ARD_CFG_TWO_RANKS) |
      (32'd3 << ARD_CFG_MAP_LSB) | (32'd1 << ARD_CFG_BL32) |
      (32'd31 << ARD_CFG_ROW_BITS_LSB) | (32'd1 << ARD_CFG_REF_PER_BANK);
  reg [3:0] cfg_idle_cnt_q;
  reg init_seen_q;
  wire cfg_idle_now;
  wire cfg_idle;
  wire cfg_stopped;
  wire [31:0] cfg_diff;
  wire [31:0] base_diff;
  wire cfg_is_cfg;
  wire cfg_late_change;
  wire cfg_ecc_clear;

  integer port_idx;

  // Split the address and strobes
  wire [11:0] apb_word_addr;
  wire [2:0] apb_qos_port;
  wire [1:0] apb_qos_reg;
  wire [2:0] wr_qos_port;
  wire [1:0] wr_qos_reg;
  wire [31:0] apb_bits;
  wire [31:0] wr_bits;

  assign apb_word_addr = {paddr[11:2], 2'b00};
  assign apb_qos_port = paddr[6:4];
  assign apb_qos_reg = paddr[3:2];
  assign wr_qos_port = wr_addr[6:4];
  assign wr_qos_reg = wr_addr[3:2];
  assign apb_bits = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  assign wr_bits = {{8{wr_strb[3]}}, {8{wr_strb[2]}}, {8{wr_strb[1]}}, {8{wr_strb[0]}}};

  // Assemble register words
  wire [31:0] reg_cfg;
  wire [31:0] reg_ecc_base;
  wire [31:0] reg_page;
  wire [31:0] reg_sched;
  wire [31:0] reg_ref;
  wire [31:0] reg_pwr;
  wire [31:0] reg_age;
  wire [31:0] reg_seq;

  assign reg_cfg = ({30'd0, csr_bank_org} << ARD_CFG_BANK_ORG_LSB) |
      ({31'd0, csr_two_ranks} << ARD_CFG_TWO_RANKS) |
      ({30'd0, csr_map} << ARD_CFG_MAP_LSB) |
      ({31'd0, csr_bl32} << ARD_CFG_BL32) |
      ({31'd0, csr_ecc_en} << ARD_CFG_ECC_EN) |
      ({27'd0, csr_row_bits} << ARD_CFG_ROW_BITS_LSB) |
      ({31'd0, csr_ref_per_bank} << ARD_CFG_REF_PER_BANK);
  assign reg_ecc_base = {5'd0, csr_ecc_base};
  assign reg_page = ({30'd0, csr_page_policy} << ARD_PAGE_POLICY_LSB) |
      ({16'd0, csr_page_timer} << ARD_PAGE_TIMER_LSB);
  assign reg_sched = ({26'd0, csr_wr_hi} << ARD_SCHED_WR_HI_LSB) |
      ({26'd0, csr_wr_lo} << ARD_SCHED_WR_LO_LSB) |
      ({24'd0, csr_rank_group} << ARD_SCHED_RANK_GROUP_LSB);
  assign reg_ref = ({28'd0, csr_ref_limit} << ARD_REF_LIMIT_LSB) | ({31'd0, csr_ref_en} << ARD_REF_EN);
  assign reg_pwr = ({16'd0, csr_pd_idle} << ARD_PWR_PD_IDLE_LSB) |
      ({16'd0, csr_sr_idle} << ARD_PWR_SR_IDLE_LSB);
  assign reg_age = {20'd0, csr_age_limit};
  assign reg_seq = {26'd0, csr_mrw_count} << ARD_SEQ_MRW_COUNT_LSB;

  // Select a main-group word held here
  always @(*) begin
    case (apb_word_addr)
      ARD_REG_CFG: cfg_rd_word = reg_cfg;
      ARD_REG_ECC_BASE: cfg_rd_word = reg_ecc_base;
      ARD_REG_PAGE: cfg_rd_word = reg_page;
      ARD_REG_SCHED: cfg_rd_word = reg_sched;
      ARD_REG_REF: cfg_rd_word = reg_ref;
      ARD_REG_PWR: cfg_rd_word = reg_pwr;
      ARD_REG_AGE: cfg_rd_word = reg_age;
      ARD_REG_SEQ: cfg_rd_word = reg_seq;
      ARD_REG_FREQ: cfg_rd_word = {16'd0, csr_freq_timeout};
      default: cfg_rd_word = 32'd0;
    endcase
  end

  // Select a QoS word
  always @(*) begin
    qos_rd_word = 32'd0;
    for (port_idx = 0; port_idx < ARD_NPORT; port_idx = port_idx + 1) begin
      if (apb_qos_port == port_idx[2:0]) begin
        case (apb_qos_reg)
          2'd0: begin
            qos_rd_word = ({30'd0, csr_qos_class[port_idx*2+:2]} << ARD_QOS_CLASS_LSB) |
                ({24'd0, csr_qos_max_rd[port_idx*8+:8]} << ARD_QOS_MAX_RD_LSB);
          end
          2'd1: qos_rd_word = {20'd0, csr_qos_deadline[port_idx*12+:12]};
          default: begin
            qos_rd_word = ({16'd0, csr_qos_rate[port_idx*16+:16]} << ARD_QOS_RATE_LSB) |
                ({24'd0, csr_qos_depth[port_idx*8+:8]} << ARD_QOS_DEPTH_LSB);
          end
        endcase
      end
    end
  end

  // Refuse a static write unless the controller is stopped. After the first initialization only a
  // write that clears ECC_EN may change the value, and only once the data path has been idle for
  // IDLE_HISTORY cycles, so no access or check byte spans the change.
  assign cfg_idle_now = traffic_idle && !ecc_flush_busy && !scrub_init_busy && !csr_ecc_flush;
  assign cfg_idle = cfg_idle_now && (cfg_idle_cnt_q == IDLE_HISTORY);
  assign cfg_stopped = !seq_running && !seq_init_busy && !seq_freq_busy && !csr_init_start &&
      (!init_seen_q || csr_quiesce_req);
  // Form the changes to both static registers side by side, so the address only chooses the result
  assign cfg_is_cfg = (apb_word_addr == ARD_REG_CFG);
  assign cfg_diff = (pwdata ^ reg_cfg) & apb_bits;
  assign base_diff = (pwdata ^ reg_ecc_base) & apb_bits & {5'd0, {27{1'b1}}};
  assign cfg_ecc_clear = cfg_is_cfg && cfg_diff[ARD_CFG_ECC_EN] && csr_ecc_en;
  assign cfg_late_change = cfg_is_cfg ?
      ((|(cfg_diff & CFG_DRAM_BITS)) || (cfg_diff[ARD_CFG_ECC_EN] && !csr_ecc_en)) : (|base_diff);
  assign cfg_refused = pwrite && apb_static &&
      (!cfg_stopped || (init_seen_q && cfg_late_change) || (cfg_ecc_clear && !cfg_idle));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_idle_cnt_q <= IDLE_HISTORY;
      init_seen_q <= 1'b0;
    end else begin
      if (!cfg_idle_now) begin
        cfg_idle_cnt_q <= 4'd0;
      end else if (cfg_idle_cnt_q != IDLE_HISTORY) begin
        cfg_idle_cnt_q <= cfg_idle_cnt_q + 1'b1;
      end
      if (apb_write && (wr_addr == ARD_REG_CTRL) && wr_data[ARD_CTRL_INIT_START] && wr_strb[0]) begin
        init_seen_q <= 1'b1;
      end
    end
  end

  // Static configuration
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_bank_org     <= ARD_CFG_RESET[ARD_CFG_BANK_ORG_LSB+:2];
      csr_two_ranks    <= ARD_CFG_RESET[ARD_CFG_TWO_RANKS];
      csr_map          <= ARD_CFG_RESET[ARD_CFG_MAP_LSB+:2];
      csr_bl32         <= ARD_CFG_RESET[ARD_CFG_BL32];
      csr_ecc_en       <= ARD_CFG_RESET[ARD_CFG_ECC_EN];
      csr_row_bits     <= ARD_CFG_RESET[ARD_CFG_ROW_BITS_LSB+:ARD_CFG_ROW_BITS_W];
      csr_ref_per_bank <= ARD_CFG_RESET[ARD_CFG_REF_PER_BANK];
      csr_ecc_base     <= ECC_BASE_RESET;
    end else if (apb_write) begin
      if (wr_addr == ARD_REG_CFG) begin
        if (wr_strb[0]) begin
          csr_bank_org  <= wr_data[ARD_CFG_BANK_ORG_LSB+:2];
          csr_two_ranks <= wr_data[ARD_CFG_TWO_RANKS];
          csr_map       <= wr_data[ARD_CFG_MAP_LSB+:2];
          csr_bl32      <= wr_data[ARD_CFG_BL32];
          csr_ecc_en    <= wr_data[ARD_CFG_ECC_EN];
        end
        if (wr_strb[1]) begin
          csr_row_bits <= wr_data[ARD_CFG_ROW_BITS_LSB+:ARD_CFG_ROW_BITS_W];
        end
        if (wr_strb[2]) begin
          csr_ref_per_bank <= wr_data[ARD_CFG_REF_PER_BANK];
        end
      end
      if (wr_addr == ARD_REG_ECC_BASE) begin
        csr_ecc_base <= (csr_ecc_base & ~wr_bits[26:0]) | (wr_data[26:0] & wr_bits[26:0]);
      end
    end
  end

  // Run-time settings
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_page_policy <= 2'd0;
      csr_page_timer  <= PAGE_TIMER_RESET;
      csr_wr_hi       <= ARD_SCHED_RESET[ARD_SCHED_WR_HI_LSB+:6];
      csr_wr_lo       <= ARD_SCHED_RESET[ARD_SCHED_WR_LO_LSB+:6];
      csr_rank_group  <= ARD_SCHED_RESET[ARD_SCHED_RANK_GROUP_LSB+:8];
      csr_ref_limit   <= ARD_REF_RESET[ARD_REF_LIMIT_LSB+:4];
      csr_ref_en      <= ARD_REF_RESET[ARD_REF_EN];
      csr_pd_idle     <= 16'd0;
      csr_sr_idle     <= 16'd0;
      csr_age_limit   <= ARD_AGE_RESET[11:0];
      csr_mrw_count   <= 6'd0;
      csr_freq_timeout <= ARD_FREQ_RESET[ARD_FREQ_TIMEOUT_LSB+:16];
    end else if (apb_write) begin
      case (wr_addr)
        ARD_REG_PAGE: begin
          if (wr_strb[0]) csr_page_policy <= wr_data[ARD_PAGE_POLICY_LSB+:2];
          csr_page_timer <= (csr_page_timer & ~wr_bits[31:16]) | (wr_data[31:16] & wr_bits[31:16]);
        end
        ARD_REG_SCHED: begin
          if (wr_strb[0]) csr_wr_hi <= wr_data[ARD_SCHED_WR_HI_LSB+:6];
          if (wr_strb[1]) csr_wr_lo <= wr_data[ARD_SCHED_WR_LO_LSB+:6];
          if (wr_strb[2]) csr_rank_group <= wr_data[ARD_SCHED_RANK_GROUP_LSB+:8];
        end
        ARD_REG_REF: begin
          if (wr_strb[0]) csr_ref_limit <= wr_data[ARD_REF_LIMIT_LSB+:4];
          if (wr_strb[1]) csr_ref_en <= wr_data[ARD_REF_EN];
        end
        ARD_REG_PWR: begin
          csr_pd_idle <= (csr_pd_idle & ~wr_bits[15:0]) | (wr_data[15:0] & wr_bits[15:0]);
          csr_sr_idle <= (csr_sr_idle & ~wr_bits[31:16]) | (wr_data[31:16] & wr_bits[31:16]);
        end
        ARD_REG_AGE: begin
          csr_age_limit <= (csr_age_limit & ~wr_bits[11:0]) | (wr_data[11:0] & wr_bits[11:0]);
        end
        ARD_REG_SEQ: begin
          if (wr_strb[0]) csr_mrw_count <= wr_data[ARD_SEQ_MRW_COUNT_LSB+:6];
        end
        ARD_REG_FREQ: begin
          csr_freq_timeout <= (csr_freq_timeout & ~wr_bits[15:0]) | (wr_data[15:0] & wr_bits[15:0]);
        end
        default: ;
      endcase
    end
  end

  // Per-port QoS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (port_idx = 0; port_idx < ARD_NPORT; port_idx = port_idx + 1) begin
        csr_qos_class[port_idx*2+:2]      <= ARD_CLASS_BE;
        csr_qos_max_rd[port_idx*8+:8]     <= 8'd0;
        csr_qos_deadline[port_idx*12+:12] <= QOS_DEADLINE_RESET;
        csr_qos_rate[port_idx*16+:16]     <= 16'd0;
        csr_qos_depth[port_idx*8+:8]      <= QOS_DEPTH_RESET;
      end
    end else if (qos_wr_en) begin
      for (port_idx = 0; port_idx < ARD_NPORT; port_idx = port_idx + 1) begin
        if (wr_qos_port == port_idx[2:0]) begin
          case (wr_qos_reg)
            2'd0: begin
              if (wr_strb[0]) csr_qos_class[port_idx*2+:2] <= wr_data[ARD_QOS_CLASS_LSB+:2];
              if (wr_strb[1]) csr_qos_max_rd[port_idx*8+:8] <= wr_data[ARD_QOS_MAX_RD_LSB+:8];
            end
            2'd1: begin
              csr_qos_deadline[port_idx*12+:12] <=
                  (csr_qos_deadline[port_idx*12+:12] & ~wr_bits[11:0]) | (wr_data[11:0] & wr_bits[11:0]);
            end
            2'd2: begin
              csr_qos_rate[port_idx*16+:16] <=
                  (csr_qos_rate[port_idx*16+:16] & ~wr_bits[15:0]) | (wr_data[15:0] & wr_bits[15:0]);
              if (wr_strb[2]) csr_qos_depth[port_idx*8+:8] <= wr_data[ARD_QOS_DEPTH_LSB+:8];
            end
            default: ;
          endcase
        end
      end
    end
  end

endmodule
