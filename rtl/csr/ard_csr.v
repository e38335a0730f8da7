// APB registers

module ard_csr (
    input              clk,
    input              rst_n,
    // APB4
    input              psel,
    input              penable,
    input              pwrite,
    input      [ 11:0] paddr,
    input      [ 31:0] pwdata,
    input      [  3:0] pstrb,
    output     [ 31:0] prdata,
    output             pready,
    output reg         pslverr,
    output             irq,
    // Static configuration
    output reg [  1:0] csr_bank_org,
    output reg         csr_two_ranks,
    output reg [  1:0] csr_map,
    output reg         csr_bl32,
    output reg         csr_ecc_en,
    output reg [  4:0] csr_row_bits,
    output reg         csr_ref_per_bank,
    output reg [ 26:0] csr_ecc_base,
    // ECC scrubber and error log
    output             csr_scrub_en,
    output     [  3:0] csr_ecc_drain_after,
    output             csr_scrub_init,
    output     [ 26:0] csr_scrub_start,
    output     [ 26:0] csr_scrub_end,
    output     [ 23:0] csr_scrub_interval,
    output reg         csr_ecc_flush,
    input              scrub_init_busy,
    input              scrub_init_done,
    input              ecc_flush_busy,
    input      [  1:0] dp_err_valid,
    input      [  1:0] dp_err_ue,
    input      [ 15:0] dp_err_syndrome,
    input      [ 28:0] dp_err_beat_addr,
    input      [  2:0] dp_err_port,
    input      [  1:0] dp_err_src,
    // Run-time settings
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
    // Per-port QoS
    output reg [ 15:0] csr_qos_class,
    output reg [ 63:0] csr_qos_max_rd,
    output reg [ 95:0] csr_qos_deadline,
    output reg [127:0] csr_qos_rate,
    output reg [ 63:0] csr_qos_depth,
    // Active timing set
    output     [511:0] csr_tim_act,
    // Sequence control
    output reg         csr_init_start,
    output reg         csr_quiesce_req,
    output reg         csr_freq_start,
    output reg [  1:0] csr_freq_target,
    output reg [ 15:0] csr_freq_timeout,
    output reg [  5:0] csr_mrw_count,
    output     [ 31:0] csr_mrw_entry,
    // Sequencer status
    input              seq_running,
    input              seq_init_busy,
    input              seq_quiesced,
    input              seq_tim_load,
    input      [  1:0] seq_tim_sel,
    input      [  4:0] seq_mrw_idx,
    input              seq_mrr_valid,
    input      [  7:0] seq_mrr_data,
    input              seq_init_done,
    input              seq_freq_busy,
    input              seq_freq_done,
    input              seq_freq_err,
    input      [  1:0] seq_freq_cause,
    input              phy_fault,
    input              txq_rq_empty,
    input              txq_wq_empty,
    input              traffic_idle,
    // Counter events
    input              sch_row_hit_any,
    input      [  1:0] phy_cmd_valid,
    input      [  7:0] phy_cmd_code,
    input      [  1:0] phy_cmd_rank,
    input      [  1:0] phy_cmd_bl32,
    input              phy_wr_valid,
    input      [ 15:0] phy_wr_mask,
    input      [  7:0] axi_rd_waste_valid,
    input      [ 55:0] axi_rd_waste,
    input      [  7:0] axi_rlat_valid,
    input      [127:0] axi_rlat,
    input      [  1:0] dp_ecc_ce,
    input      [  1:0] dp_ecc_ue
);

  // Only the register map and port count of the shared sets are used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  `include "ard_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Register groups by address bits 11:7
  localparam [4:0] GRP_MAIN = 5'h00;
  localparam [4:0] GRP_QOS = 5'h02;
  localparam [4:0] GRP_TSET0 = 5'h04;
  localparam [4:0] GRP_TSET1 = 5'h05;
  localparam [4:0] GRP_TSET2 = 5'h06;
  localparam [4:0] GRP_MRW = 5'h08;
  localparam [4:0] GRP_ECC = 5'h0A;
  localparam [4:0] GRP_CNT = 5'h0C;
  localparam [4:0] GRP_CNT2 = 5'h0D;

  // Read sources, one bit each in the registered group choice
  localparam RD_SRC_N = 7;
  localparam RD_SRC_MAIN = 0;
  localparam RD_SRC_QOS = 1;
  localparam RD_SRC_TSET = 2;
  localparam RD_SRC_MRW = 3;
  localparam RD_SRC_ECC = 4;
  localparam RD_SRC_CNT = 5;
  localparam RD_SRC_CNT_CTRL = 6;

  // Word counts of the sparse groups
  localparam [4:0] MAIN_WORDS = 5'd16;
  localparam [4:0] ECC_WORDS = 5'd8;
  localparam [4:0] CNT_WORDS = 5'd28;
  localparam [4:0] CNT2_WORDS = 5'd16;

  // Reset values not given by the register map
  localparam [26:0] ECC_BASE_RESET = 27'h1C0_0000;
  localparam [15:0] PAGE_TIMER_RESET = 16'd64;
  localparam [11:0] QOS_DEADLINE_RESET = 12'd256;
  localparam [7:0] QOS_DEPTH_RESET = 8'd16;

  // Implemented interrupt sources
  localparam [31:0] INT_BITS = (32'd1 << ARD_INT_PHY_FAULT) | (32'd1 << ARD_INT_ECC_CE) |
      (32'd1 << ARD_INT_ECC_UE) | (32'd1 << ARD_INT_INIT_DONE) | (32'd1 << ARD_INT_FREQ_DONE) |
      (32'd1 << ARD_INT_FREQ_ERR);

  integer port_idx;

  // APB phases
  wire apb_setup;
  wire apb_write;
  wire [11:0] apb_word_addr;
  wire [4:0] apb_group;
  wire [4:0] apb_word;
  wire [2:0] apb_qos_port;
  wire [1:0] apb_qos_reg;
  wire [31:0] apb_bits;
  reg apb_defined;
  reg apb_static;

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
  wire cfg_late_change;
  wire cfg_ecc_clear;
  wire cfg_refused;

  // Register state without a port of its own
  reg status_phy_fault_q;
  reg [1:0] status_active_set_q;
  reg status_freq_err_q;
  reg [1:0] status_freq_cause_q;
  reg [31:0] int_status_q;
  reg [31:0] int_enable_q;
  reg [7:0] mrr_data_q;
  reg mrr_valid_q;
  reg cnt_freeze_q;
  reg cnt_clear_q;

  // Sub-block read ports
  wire [15:0] tset_rd_data;
  wire [31:0] mrw_rd_data;
  wire [31:0] ecc_rd_data;
  wire ecc_int_ce;
  wire ecc_int_ue;
  wire [31:0] cnt_rd_word;

  // Register words as read
  wire [31:0] reg_ctrl;
  wire [31:0] reg_status;
  wire [31:0] reg_cfg;
  wire [31:0] reg_ecc_base;
  wire [31:0] reg_page;
  wire [31:0] reg_sched;
  wire [31:0] reg_ref;
  wire [31:0] reg_pwr;
  wire [31:0] reg_age;
  wire [31:0] reg_seq;
  wire [31:0] reg_mrr;
  reg [31:0] reg_qos;

  // Decode the address
  assign apb_setup = psel && !penable;
  assign apb_write = psel && penable && pwrite && pready && !pslverr;
  assign apb_word_addr = {paddr[11:2], 2'b00};
  assign apb_group = paddr[11:7];
  assign apb_word = paddr[6:2];
  assign apb_qos_port = paddr[6:4];
  assign apb_qos_reg = paddr[3:2];
  assign apb_bits = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};

  always @(*) begin
    apb_static = 1'b0;
    case (apb_group)
      GRP_MAIN: begin
        apb_defined = (apb_word < MAIN_WORDS);
        apb_static  = (apb_word_addr == ARD_REG_CFG) || (apb_word_addr == ARD_REG_ECC_BASE);
      end
      GRP_QOS: apb_defined = (apb_qos_reg != 2'd3);
      GRP_TSET0, GRP_TSET1, GRP_TSET2, GRP_MRW: apb_defined = 1'b1;
      GRP_ECC: apb_defined = (apb_word < ECC_WORDS);
      GRP_CNT: apb_defined = (apb_word < CNT_WORDS);
      GRP_CNT2: apb_defined = (apb_word < CNT2_WORDS);
      default: apb_defined = 1'b0;
    endcase
    if (paddr[1:0] != 2'b00) begin
      apb_defined = 1'b0;
    end
  end

  // Assemble register words
  assign reg_ctrl = ({30'd0, csr_freq_target} << ARD_CTRL_FREQ_TARGET_LSB) |
      ({31'd0, csr_quiesce_req} << ARD_CTRL_QUIESCE);
  assign reg_status = ({31'd0, seq_running} << ARD_STATUS_RUNNING) |
      ({31'd0, seq_init_busy} << ARD_STATUS_INIT_BUSY) |
      ({31'd0, seq_quiesced} << ARD_STATUS_QUIESCED) |
      ({31'd0, seq_freq_busy} << ARD_STATUS_FREQ_BUSY) |
      ({30'd0, status_active_set_q} << ARD_STATUS_ACTIVE_SET_LSB) |
      ({31'd0, status_phy_fault_q} << ARD_STATUS_PHY_FAULT) |
      ({31'd0, status_freq_err_q} << ARD_STATUS_FREQ_ERR) |
      ({30'd0, status_freq_cause_q} << ARD_STATUS_FREQ_CAUSE_LSB) |
      ({31'd0, txq_rq_empty} << ARD_STATUS_RQ_EMPTY) |
      ({31'd0, txq_wq_empty} << ARD_STATUS_WQ_EMPTY);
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
  assign reg_mrr = {23'd0, mrr_valid_q, mrr_data_q};

  always @(*) begin
    reg_qos = 32'd0;
    for (port_idx = 0; port_idx < ARD_NPORT; port_idx = port_idx + 1) begin
      if (apb_qos_port == port_idx[2:0]) begin
        case (apb_qos_reg)
          2'd0: begin
            reg_qos = ({30'd0, csr_qos_class[port_idx*2+:2]} << ARD_QOS_CLASS_LSB) |
                ({24'd0, csr_qos_max_rd[port_idx*8+:8]} << ARD_QOS_MAX_RD_LSB);
          end
          2'd1: reg_qos = {20'd0, csr_qos_deadline[port_idx*12+:12]};
          default: begin
            reg_qos = ({16'd0, csr_qos_rate[port_idx*16+:16]} << ARD_QOS_RATE_LSB) |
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
  assign cfg_diff = (apb_word_addr == ARD_REG_CFG) ? ((pwdata ^ reg_cfg) & apb_bits) :
      ((pwdata ^ reg_ecc_base) & apb_bits & {5'd0, {27{1'b1}}});
  assign cfg_ecc_clear = (apb_word_addr == ARD_REG_CFG) && cfg_diff[ARD_CFG_ECC_EN] && csr_ecc_en;
  assign cfg_late_change = (apb_word_addr == ARD_REG_CFG) ?
      ((|(cfg_diff & CFG_DRAM_BITS)) || (cfg_diff[ARD_CFG_ECC_EN] && !csr_ecc_en)) : (|cfg_diff);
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
      if (apb_write && (paddr == ARD_REG_CTRL) && pwdata[ARD_CTRL_INIT_START] && pstrb[0]) begin
        init_seen_q <= 1'b1;
      end
    end
  end

  // Select a word within each register group
  reg [31:0] main_rd_word;
  always @(*) begin
    case (apb_word_addr)
      ARD_REG_ID: main_rd_word = ARD_ID_VALUE;
      ARD_REG_VERSION: main_rd_word = ARD_VERSION_VALUE;
      ARD_REG_CTRL: main_rd_word = reg_ctrl;
      ARD_REG_STATUS: main_rd_word = reg_status;
      ARD_REG_CFG: main_rd_word = reg_cfg;
      ARD_REG_ECC_BASE: main_rd_word = reg_ecc_base;
      ARD_REG_PAGE: main_rd_word = reg_page;
      ARD_REG_SCHED: main_rd_word = reg_sched;
      ARD_REG_REF: main_rd_word = reg_ref;
      ARD_REG_PWR: main_rd_word = reg_pwr;
      ARD_REG_AGE: main_rd_word = reg_age;
      ARD_REG_SEQ: main_rd_word = reg_seq;
      ARD_REG_INT_STATUS: main_rd_word = int_status_q;
      ARD_REG_INT_ENABLE: main_rd_word = int_enable_q;
      ARD_REG_MRR_DATA: main_rd_word = reg_mrr;
      ARD_REG_FREQ: main_rd_word = {16'd0, csr_freq_timeout};
      default: main_rd_word = 32'd0;
    endcase
  end

  // Choose the group of a defined read in its setup phase
  wire apb_read = apb_setup && !pwrite && apb_defined;
  wire apb_cnt_ctrl = (apb_word_addr == ARD_REG_CNT_CTRL);
  reg [RD_SRC_N-1:0] apb_rd_src;
  always @(*) begin
    apb_rd_src = {RD_SRC_N{1'b0}};
    case (apb_group)
      GRP_MAIN: apb_rd_src[RD_SRC_MAIN] = apb_read;
      GRP_QOS: apb_rd_src[RD_SRC_QOS] = apb_read;
      GRP_TSET0, GRP_TSET1, GRP_TSET2: apb_rd_src[RD_SRC_TSET] = apb_read;
      GRP_MRW: apb_rd_src[RD_SRC_MRW] = apb_read;
      GRP_ECC: apb_rd_src[RD_SRC_ECC] = apb_read;
      GRP_CNT: begin
        apb_rd_src[RD_SRC_CNT_CTRL] = apb_read && apb_cnt_ctrl;
        apb_rd_src[RD_SRC_CNT] = apb_read && !apb_cnt_ctrl;
      end
      GRP_CNT2: apb_rd_src[RD_SRC_CNT] = apb_read;
      default: ;
    endcase
  end

  // Answer in the access phase from registers loaded in the setup phase. Each group's word and
  // the one-hot group choice are registered apart, so the address only reaches the group
  // multiplexers before the edge and PRDATA is an AND-OR of registers after it.
  reg apb_ready_q;
  reg [RD_SRC_N-1:0] rd_src_q;
  reg [31:0] rd_main_q;
  reg [31:0] rd_qos_q;
  reg [15:0] rd_tset_q;
  reg [31:0] rd_mrw_q;
  reg [31:0] rd_ecc_q;
  reg [31:0] rd_cnt_q;
  reg rd_freeze_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
      pslverr <= 1'b0;
      rd_src_q <= {RD_SRC_N{1'b0}};
    end else begin
      apb_ready_q <= 1'b1;
      pslverr <= apb_setup && (!apb_defined || cfg_refused);
      rd_src_q <= apb_rd_src;
    end
  end

  always @(posedge clk) begin
    rd_main_q   <= main_rd_word;
    rd_qos_q    <= reg_qos;
    rd_tset_q   <= tset_rd_data;
    rd_mrw_q    <= mrw_rd_data;
    rd_ecc_q    <= ecc_rd_data;
    rd_cnt_q    <= cnt_rd_word;
    rd_freeze_q <= cnt_freeze_q;
  end

  assign prdata = ({32{rd_src_q[RD_SRC_MAIN]}} & rd_main_q) |
      ({32{rd_src_q[RD_SRC_QOS]}} & rd_qos_q) |
      ({32{rd_src_q[RD_SRC_TSET]}} & {16'd0, rd_tset_q}) |
      ({32{rd_src_q[RD_SRC_MRW]}} & rd_mrw_q) |
      ({32{rd_src_q[RD_SRC_ECC]}} & rd_ecc_q) |
      ({32{rd_src_q[RD_SRC_CNT]}} & rd_cnt_q) |
      ({32{rd_src_q[RD_SRC_CNT_CTRL]}} & {30'd0, rd_freeze_q, 1'b0});

  // Hold PREADY low on the reset level itself, also before the first clock edge of a reset
  assign pready = apb_ready_q && rst_n;

  // Control pulses and levels
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      csr_init_start  <= 1'b0;
      csr_freq_start  <= 1'b0;
      csr_ecc_flush   <= 1'b0;
      csr_quiesce_req <= 1'b0;
      csr_freq_target <= 2'd0;
    end else begin
      csr_init_start <= 1'b0;
      csr_freq_start <= 1'b0;
      csr_ecc_flush  <= 1'b0;
      if (apb_write && (paddr == ARD_REG_CTRL)) begin
        csr_init_start <= pwdata[ARD_CTRL_INIT_START] && pstrb[0];
        csr_freq_start <= pwdata[ARD_CTRL_FREQ_START] && pstrb[0];
        csr_ecc_flush  <= pwdata[ARD_CTRL_ECC_FLUSH] && pstrb[1];
        if (pstrb[0]) begin
          csr_quiesce_req <= pwdata[ARD_CTRL_QUIESCE];
          csr_freq_target <= pwdata[ARD_CTRL_FREQ_TARGET_LSB+:2];
        end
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
      if (paddr == ARD_REG_CFG) begin
        if (pstrb[0]) begin
          csr_bank_org  <= pwdata[ARD_CFG_BANK_ORG_LSB+:2];
          csr_two_ranks <= pwdata[ARD_CFG_TWO_RANKS];
          csr_map       <= pwdata[ARD_CFG_MAP_LSB+:2];
          csr_bl32      <= pwdata[ARD_CFG_BL32];
          csr_ecc_en    <= pwdata[ARD_CFG_ECC_EN];
        end
        if (pstrb[1]) begin
          csr_row_bits <= pwdata[ARD_CFG_ROW_BITS_LSB+:ARD_CFG_ROW_BITS_W];
        end
        if (pstrb[2]) begin
          csr_ref_per_bank <= pwdata[ARD_CFG_REF_PER_BANK];
        end
      end
      if (paddr == ARD_REG_ECC_BASE) begin
        csr_ecc_base <= (csr_ecc_base & ~apb_bits[26:0]) | (pwdata[26:0] & apb_bits[26:0]);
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
      case (paddr)
        ARD_REG_PAGE: begin
          if (pstrb[0]) csr_page_policy <= pwdata[ARD_PAGE_POLICY_LSB+:2];
          csr_page_timer <= (csr_page_timer & ~apb_bits[31:16]) | (pwdata[31:16] & apb_bits[31:16]);
        end
        ARD_REG_SCHED: begin
          if (pstrb[0]) csr_wr_hi <= pwdata[ARD_SCHED_WR_HI_LSB+:6];
          if (pstrb[1]) csr_wr_lo <= pwdata[ARD_SCHED_WR_LO_LSB+:6];
          if (pstrb[2]) csr_rank_group <= pwdata[ARD_SCHED_RANK_GROUP_LSB+:8];
        end
        ARD_REG_REF: begin
          if (pstrb[0]) csr_ref_limit <= pwdata[ARD_REF_LIMIT_LSB+:4];
          if (pstrb[1]) csr_ref_en <= pwdata[ARD_REF_EN];
        end
        ARD_REG_PWR: begin
          csr_pd_idle <= (csr_pd_idle & ~apb_bits[15:0]) | (pwdata[15:0] & apb_bits[15:0]);
          csr_sr_idle <= (csr_sr_idle & ~apb_bits[31:16]) | (pwdata[31:16] & apb_bits[31:16]);
        end
        ARD_REG_AGE: begin
          csr_age_limit <= (csr_age_limit & ~apb_bits[11:0]) | (pwdata[11:0] & apb_bits[11:0]);
        end
        ARD_REG_SEQ: begin
          if (pstrb[0]) csr_mrw_count <= pwdata[ARD_SEQ_MRW_COUNT_LSB+:6];
        end
        ARD_REG_FREQ: begin
          csr_freq_timeout <= (csr_freq_timeout & ~apb_bits[15:0]) | (pwdata[15:0] & apb_bits[15:0]);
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
    end else if (apb_write && (apb_group == GRP_QOS)) begin
      for (port_idx = 0; port_idx < ARD_NPORT; port_idx = port_idx + 1) begin
        if (apb_qos_port == port_idx[2:0]) begin
          case (apb_qos_reg)
            2'd0: begin
              if (pstrb[0]) csr_qos_class[port_idx*2+:2] <= pwdata[ARD_QOS_CLASS_LSB+:2];
              if (pstrb[1]) csr_qos_max_rd[port_idx*8+:8] <= pwdata[ARD_QOS_MAX_RD_LSB+:8];
            end
            2'd1: begin
              csr_qos_deadline[port_idx*12+:12] <=
                  (csr_qos_deadline[port_idx*12+:12] & ~apb_bits[11:0]) | (pwdata[11:0] & apb_bits[11:0]);
            end
            2'd2: begin
              csr_qos_rate[port_idx*16+:16] <=
                  (csr_qos_rate[port_idx*16+:16] & ~apb_bits[15:0]) | (pwdata[15:0] & apb_bits[15:0]);
              if (pstrb[2]) csr_qos_depth[port_idx*8+:8] <= pwdata[ARD_QOS_DEPTH_LSB+:8];
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Interrupts, set wins over a clear in the same cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= 32'd0;
      int_enable_q <= 32'd0;
    end else begin
      if (apb_write && (paddr == ARD_REG_INT_ENABLE)) begin
        int_enable_q <= ((int_enable_q & ~apb_bits) | (pwdata & apb_bits)) & INT_BITS;
      end
      int_status_q <= ((apb_write && (paddr == ARD_REG_INT_STATUS)) ?
                       (int_status_q & ~(pwdata & apb_bits)) : int_status_q) |
          ({31'd0, phy_fault} << ARD_INT_PHY_FAULT) |
          ({31'd0, ecc_int_ce} << ARD_INT_ECC_CE) |
          ({31'd0, ecc_int_ue} << ARD_INT_ECC_UE) |
          ({31'd0, seq_init_done} << ARD_INT_INIT_DONE) |
          ({31'd0, seq_freq_done} << ARD_INT_FREQ_DONE) |
          ({31'd0, seq_freq_err} << ARD_INT_FREQ_ERR);
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // Status and mode-register read capture, cleared by an initialization start
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_phy_fault_q  <= 1'b0;
      status_active_set_q <= 2'd0;
      status_freq_err_q   <= 1'b0;
      status_freq_cause_q <= 2'd0;
      mrr_data_q          <= 8'd0;
      mrr_valid_q         <= 1'b0;
    end else begin
      if (csr_init_start) begin
        status_phy_fault_q <= 1'b0;
        status_freq_err_q  <= 1'b0;
        mrr_valid_q        <= 1'b0;
      end
      if (phy_fault) begin
        status_phy_fault_q <= 1'b1;
      end
      if (seq_freq_err) begin
        status_freq_err_q   <= 1'b1;
        status_freq_cause_q <= seq_freq_cause;
      end
      if (seq_tim_load && (seq_tim_sel != 2'd3)) begin
        status_active_set_q <= seq_tim_sel;
      end
      if (seq_mrr_valid) begin
        mrr_data_q  <= seq_mrr_data;
        mrr_valid_q <= 1'b1;
      end
    end
  end

  // Counter control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_freeze_q <= 1'b0;
      cnt_clear_q  <= 1'b0;
    end else begin
      cnt_clear_q <= 1'b0;
      if (apb_write && (paddr == ARD_REG_CNT_CTRL) && pstrb[0]) begin
        cnt_freeze_q <= pwdata[ARD_CNT_FREEZE];
        cnt_clear_q  <= pwdata[ARD_CNT_CLEAR];
      end
    end
  end

  // Timing sets
  ard_csr_tset u_tset (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_wr_en   (apb_write && (apb_group >= GRP_TSET0) && (apb_group <= GRP_TSET2)),
      .tset_wr_set  (paddr[8:7]),
      .tset_wr_field(apb_word),
      .tset_wr_data (pwdata[15:0]),
      .tset_wr_strb (pstrb[1:0]),
      .tset_rd_set  (paddr[8:7]),
      .tset_rd_field(apb_word),
      .tset_rd_data (tset_rd_data),
      .seq_tim_load (seq_tim_load),
      .seq_tim_sel  (seq_tim_sel),
      .csr_tim_act  (csr_tim_act)
  );

  // Mode-register table
  ard_csr_mrw u_mrw (
      .clk          (clk),
      .rst_n        (rst_n),
      .mrw_wr_en    (apb_write && (apb_group == GRP_MRW)),
      .mrw_wr_idx   (apb_word),
      .mrw_wr_data  (pwdata),
      .mrw_wr_strb  (pstrb),
      .mrw_rd_idx   (apb_word),
      .mrw_rd_data  (mrw_rd_data),
      .seq_mrw_idx  (seq_mrw_idx),
      .csr_mrw_entry(csr_mrw_entry)
  );

  // ECC, scrub and error log
  ard_csr_ecc u_ecc (
      .clk               (clk),
      .rst_n             (rst_n),
      .ecc_wr_en         (apb_write && (apb_group == GRP_ECC)),
      .ecc_wr_word       (apb_word[2:0]),
      .ecc_wr_data       (pwdata),
      .ecc_wr_strb       (pstrb),
      .ecc_rd_word       (apb_word[2:0]),
      .ecc_rd_data       (ecc_rd_data),
      .csr_scrub_en      (csr_scrub_en),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .ecc_flush_busy    (ecc_flush_busy),
      .dp_err_valid      (dp_err_valid),
      .dp_err_ue         (dp_err_ue),
      .dp_err_syndrome   (dp_err_syndrome),
      .dp_err_beat_addr  (dp_err_beat_addr),
      .dp_err_port       (dp_err_port),
      .dp_err_src        (dp_err_src),
      .ecc_int_ce        (ecc_int_ce),
      .ecc_int_ue        (ecc_int_ue)
  );

  // Counters
  ard_csr_cnt u_cnt (
      .clk               (clk),
      .rst_n             (rst_n),
      .cnt_clear         (cnt_clear_q),
      .cnt_freeze        (cnt_freeze_q),
      .cnt_lo_read       (apb_setup && !pwrite && (paddr == ARD_REG_CNT_TOTAL_LO)),
      .csr_bl32          (csr_bl32),
      .csr_tim_act       (csr_tim_act),
      .csr_qos_class     (csr_qos_class),
      .seq_running       (seq_running),
      .txq_rq_empty      (txq_rq_empty),
      .txq_wq_empty      (txq_wq_empty),
      .sch_row_hit_any   (sch_row_hit_any),
      .phy_cmd_valid     (phy_cmd_valid),
      .phy_cmd_code      (phy_cmd_code),
      .phy_cmd_rank      (phy_cmd_rank),
      .phy_cmd_bl32      (phy_cmd_bl32),
      .phy_wr_valid      (phy_wr_valid),
      .phy_wr_mask       (phy_wr_mask),
      .axi_rd_waste_valid(axi_rd_waste_valid),
      .axi_rd_waste      (axi_rd_waste),
      .axi_rlat_valid    (axi_rlat_valid),
      .axi_rlat          (axi_rlat),
      .dp_ecc_ce         (dp_ecc_ce),
      .dp_ecc_ue         (dp_ecc_ue),
      .cnt_bound_wr      (apb_write && (apb_group == GRP_CNT2) && (apb_word[4:3] == 2'd1)),
      .cnt_bound_idx     (apb_word[2:0]),
      .cnt_bound_data    (pwdata[15:0]),
      .cnt_bound_strb    (pstrb[1:0]),
      .cnt_rd_grp        (apb_group == GRP_CNT2),
      .cnt_rd_word       (apb_word),
      .cnt_rd_data       (cnt_rd_word)
  );

endmodule
