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
    output reg         irq,
    // Static configuration
    output     [  1:0] csr_bank_org,
    output             csr_two_ranks,
    output     [  1:0] csr_map,
    output             csr_bl32,
    output             csr_ecc_en,
    output     [  4:0] csr_row_bits,
    output             csr_ref_per_bank,
    output     [ 26:0] csr_ecc_base,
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
    output     [  1:0] csr_page_policy,
    output     [ 15:0] csr_page_timer,
    output     [  5:0] csr_wr_hi,
    output     [  5:0] csr_wr_lo,
    output     [  7:0] csr_rank_group,
    output     [  3:0] csr_ref_limit,
    output             csr_ref_en,
    output     [ 15:0] csr_pd_idle,
    output     [ 15:0] csr_sr_idle,
    output     [ 11:0] csr_age_limit,
    // Per-port QoS
    output     [ 15:0] csr_qos_class,
    output     [ 63:0] csr_qos_max_rd,
    output     [ 95:0] csr_qos_deadline,
    output     [127:0] csr_qos_rate,
    output     [ 63:0] csr_qos_depth,
    // Active timing set
    output     [511:0] csr_tim_act,
    // Sequence control
    output reg         csr_init_start,
    output reg         csr_quiesce_req,
    output reg         csr_freq_start,
    output reg [  1:0] csr_freq_target,
    output     [ 15:0] csr_freq_timeout,
    output     [  5:0] csr_mrw_count,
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

  // Only the register map of the shared sets is used here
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

  // Implemented interrupt sources
  localparam [31:0] INT_BITS = (32'd1 << ARD_INT_PHY_FAULT) | (32'd1 << ARD_INT_ECC_CE) |
      (32'd1 << ARD_INT_ECC_UE) | (32'd1 << ARD_INT_INIT_DONE) | (32'd1 << ARD_INT_FREQ_DONE) |
      (32'd1 << ARD_INT_FREQ_ERR);

  // APB phases
  wire apb_setup;
  wire apb_write;
  wire [11:0] apb_word_addr;
  wire [4:0] apb_group;
  wire [4:0] apb_word;
  wire [1:0] apb_qos_reg;
  wire [31:0] wr_bits;
  reg apb_defined;
  reg apb_static;
  reg apb_ready_q;
  reg wr_go_q;
  reg [11:0] wr_addr_q;
  reg [31:0] wr_data_q;
  reg [3:0] wr_strb_q;
  wire apb_capture;
  wire [4:0] wr_group;
  wire [4:0] wr_word;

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
  wire [31:0] reg_mrr;
  wire [31:0] cfg_rd_word;
  wire [31:0] qos_rd_word;
  wire cfg_refused;

  // Decode the address
  assign apb_setup = psel && !penable;
  assign apb_write = wr_go_q && !pslverr;
  assign apb_word_addr = {paddr[11:2], 2'b00};
  assign apb_group = paddr[11:7];
  assign apb_word = paddr[6:2];
  assign apb_qos_reg = paddr[3:2];

  // Take a write with its address, data and strobes in the setup phase, which APB holds stable into
  // the access phase. The write then runs in the access phase from registers alone, because the
  // port's inputs arrive late and would drive every writable register. An access phase held by PREADY
  // in the first cycle after reset is taken again, and its write runs unchecked as PSLVERR is low
  // for it.
  assign apb_capture = psel && (!penable || !apb_ready_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_go_q   <= 1'b0;
      wr_addr_q <= 12'd0;
      wr_data_q <= 32'd0;
      wr_strb_q <= 4'd0;
    end else begin
      wr_go_q <= apb_capture && pwrite;
      if (apb_capture) begin
        wr_addr_q <= paddr;
        wr_data_q <= pwdata;
        wr_strb_q <= pstrb;
      end
    end
  end

  assign wr_group = wr_addr_q[11:7];
  assign wr_word  = wr_addr_q[6:2];
  assign wr_bits  = {{8{wr_strb_q[3]}}, {8{wr_strb_q[2]}}, {8{wr_strb_q[1]}}, {8{wr_strb_q[0]}}};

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
  assign reg_mrr = {23'd0, mrr_valid_q, mrr_data_q};

  // Select a word within each register group
  reg [31:0] main_rd_word;
  always @(*) begin
    case (apb_word_addr)
      ARD_REG_ID: main_rd_word = ARD_ID_VALUE;
      ARD_REG_VERSION: main_rd_word = ARD_VERSION_VALUE;
      ARD_REG_CTRL: main_rd_word = reg_ctrl;
      ARD_REG_STATUS: main_rd_word = reg_status;
      ARD_REG_INT_STATUS: main_rd_word = int_status_q;
      ARD_REG_INT_ENABLE: main_rd_word = int_enable_q;
      ARD_REG_MRR_DATA: main_rd_word = reg_mrr;
      default: main_rd_word = cfg_rd_word;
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
    rd_qos_q    <= qos_rd_word;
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
      if (apb_write && (wr_addr_q == ARD_REG_CTRL)) begin
        csr_init_start <= wr_data_q[ARD_CTRL_INIT_START] && wr_strb_q[0];
        csr_freq_start <= wr_data_q[ARD_CTRL_FREQ_START] && wr_strb_q[0];
        csr_ecc_flush  <= wr_data_q[ARD_CTRL_ECC_FLUSH] && wr_strb_q[1];
        if (wr_strb_q[0]) begin
          csr_quiesce_req <= wr_data_q[ARD_CTRL_QUIESCE];
          csr_freq_target <= wr_data_q[ARD_CTRL_FREQ_TARGET_LSB+:2];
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
      if (apb_write && (wr_addr_q == ARD_REG_INT_ENABLE)) begin
        int_enable_q <= ((int_enable_q & ~wr_bits) | (wr_data_q & wr_bits)) & INT_BITS;
      end
      int_status_q <= ((apb_write && (wr_addr_q == ARD_REG_INT_STATUS)) ?
                       (int_status_q & ~(wr_data_q & wr_bits)) : int_status_q) |
          ({31'd0, phy_fault} << ARD_INT_PHY_FAULT) |
          ({31'd0, ecc_int_ce} << ARD_INT_ECC_CE) |
          ({31'd0, ecc_int_ue} << ARD_INT_ECC_UE) |
          ({31'd0, seq_init_done} << ARD_INT_INIT_DONE) |
          ({31'd0, seq_freq_done} << ARD_INT_FREQ_DONE) |
          ({31'd0, seq_freq_err} << ARD_INT_FREQ_ERR);
    end
  end

  // Drive irq from a flop, because the interrupt controller synchronizes it into its own clock
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(int_status_q & int_enable_q);
    end
  end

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
      if (apb_write && (wr_addr_q == ARD_REG_CNT_CTRL) && wr_strb_q[0]) begin
        cnt_freeze_q <= wr_data_q[ARD_CNT_FREEZE];
        cnt_clear_q  <= wr_data_q[ARD_CNT_CLEAR];
      end
    end
  end

  // Configuration registers and static write guard
  ard_csr_cfg u_cfg (
      .clk             (clk),
      .rst_n           (rst_n),
      .apb_write       (apb_write),
      .qos_wr_en       (apb_write && (wr_group == GRP_QOS)),
      .pwrite          (pwrite),
      .apb_static      (apb_static),
      .paddr           (paddr[11:2]),
      .wr_addr         (wr_addr_q),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .wr_data         (wr_data_q),
      .wr_strb         (wr_strb_q),
      .cfg_refused     (cfg_refused),
      .cfg_rd_word     (cfg_rd_word),
      .qos_rd_word     (qos_rd_word),
      .traffic_idle    (traffic_idle),
      .ecc_flush_busy  (ecc_flush_busy),
      .scrub_init_busy (scrub_init_busy),
      .csr_ecc_flush   (csr_ecc_flush),
      .csr_init_start  (csr_init_start),
      .csr_quiesce_req (csr_quiesce_req),
      .seq_running     (seq_running),
      .seq_init_busy   (seq_init_busy),
      .seq_freq_busy   (seq_freq_busy),
      .csr_bank_org    (csr_bank_org),
      .csr_two_ranks   (csr_two_ranks),
      .csr_map         (csr_map),
      .csr_bl32        (csr_bl32),
      .csr_ecc_en      (csr_ecc_en),
      .csr_row_bits    (csr_row_bits),
      .csr_ref_per_bank(csr_ref_per_bank),
      .csr_ecc_base    (csr_ecc_base),
      .csr_page_policy (csr_page_policy),
      .csr_page_timer  (csr_page_timer),
      .csr_wr_hi       (csr_wr_hi),
      .csr_wr_lo       (csr_wr_lo),
      .csr_rank_group  (csr_rank_group),
      .csr_ref_limit   (csr_ref_limit),
      .csr_ref_en      (csr_ref_en),
      .csr_pd_idle     (csr_pd_idle),
      .csr_sr_idle     (csr_sr_idle),
      .csr_age_limit   (csr_age_limit),
      .csr_mrw_count   (csr_mrw_count),
      .csr_freq_timeout(csr_freq_timeout),
      .csr_qos_class   (csr_qos_class),
      .csr_qos_max_rd  (csr_qos_max_rd),
      .csr_qos_deadline(csr_qos_deadline),
      .csr_qos_rate    (csr_qos_rate),
      .csr_qos_depth   (csr_qos_depth)
  );

  // Timing sets
  ard_csr_tset u_tset (
      .clk          (clk),
      .rst_n        (rst_n),
      .tset_wr_en   (apb_write && (wr_group >= GRP_TSET0) && (wr_group <= GRP_TSET2)),
      .tset_wr_set  (wr_addr_q[8:7]),
      .tset_wr_field(wr_word),
      .tset_wr_data (wr_data_q[15:0]),
      .tset_wr_strb (wr_strb_q[1:0]),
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
      .mrw_wr_en    (apb_write && (wr_group == GRP_MRW)),
      .mrw_wr_idx   (wr_word),
      .mrw_wr_data  (wr_data_q),
      .mrw_wr_strb  (wr_strb_q),
      .mrw_rd_idx   (apb_word),
      .mrw_rd_data  (mrw_rd_data),
      .seq_mrw_idx  (seq_mrw_idx),
      .csr_mrw_entry(csr_mrw_entry)
  );

  // ECC, scrub and error log
  ard_csr_ecc u_ecc (
      .clk               (clk),
      .rst_n             (rst_n),
      .ecc_wr_en         (apb_write && (wr_group == GRP_ECC)),
      .ecc_wr_word       (wr_word[2:0]),
      .ecc_wr_data       (wr_data_q),
      .ecc_wr_strb       (wr_strb_q),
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
      .cnt_bound_wr      (apb_write && (wr_group == GRP_CNT2) && (wr_word[4:3] == 2'd1)),
      .cnt_bound_idx     (wr_word[2:0]),
      .cnt_bound_data    (wr_data_q[15:0]),
      .cnt_bound_strb    (wr_strb_q[1:0]),
      .cnt_rd_grp        (apb_group == GRP_CNT2),
      .cnt_rd_word       (apb_word),
      .cnt_rd_data       (cnt_rd_word)
  );

endmodule
