// Register block unit test

module tb_csr;

  `include "ard_defs.vh"
  `include "ard_regs.vh"

  localparam NWORD = 1024;
  localparam CLK_HALF = 5;

  // Access kinds of the register model
  localparam K_UNDEF = 0;
  localparam K_RW = 1;
  localparam K_STATIC = 2;
  localparam K_CONST = 3;
  localparam K_STATUS = 4;
  localparam K_W1C = 5;
  localparam K_CTRL = 6;
  localparam K_CNTCTRL = 7;
  localparam K_COUNT = 8;
  localparam K_ZERO = 9;
  localparam K_MRR = 10;
  localparam K_ECCCTRL = 11;
  localparam K_ERRLOG = 12;

  reg clk;
  reg rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;

  wire [1:0] csr_bank_org;
  wire csr_two_ranks;
  wire [1:0] csr_map;
  wire csr_bl32;
  wire csr_ecc_en;
  wire [4:0] csr_row_bits;
  wire csr_ref_per_bank;
  wire [26:0] csr_ecc_base;
  wire csr_scrub_en;
  wire [3:0] csr_ecc_drain_after;
  wire csr_scrub_init;
  wire [26:0] csr_scrub_start;
  wire [26:0] csr_scrub_end;
  wire [23:0] csr_scrub_interval;
  wire csr_ecc_flush;
  reg scrub_init_busy;
  reg scrub_init_done;
  reg ecc_flush_busy;
  reg [1:0] dp_err_valid;
  reg [1:0] dp_err_ue;
  reg [15:0] dp_err_syndrome;
  reg [28:0] dp_err_beat_addr;
  reg [2:0] dp_err_port;
  reg [1:0] dp_err_src;
  wire [1:0] csr_page_policy;
  wire [15:0] csr_page_timer;
  wire [5:0] csr_wr_hi;
  wire [5:0] csr_wr_lo;
  wire [7:0] csr_rank_group;
  wire [3:0] csr_ref_limit;
  wire csr_ref_en;
  wire [15:0] csr_pd_idle;
  wire [15:0] csr_sr_idle;
  wire [11:0] csr_age_limit;
  wire [15:0] csr_qos_class;
  wire [63:0] csr_qos_max_rd;
  wire [95:0] csr_qos_deadline;
  wire [127:0] csr_qos_rate;
  wire [63:0] csr_qos_depth;
  wire [511:0] csr_tim_act;
  wire csr_init_start;
  wire csr_quiesce_req;
  wire csr_freq_start;
  wire [1:0] csr_freq_target;
  wire [15:0] csr_freq_timeout;
  wire [5:0] csr_mrw_count;
  wire [31:0] csr_mrw_entry;

  reg seq_running;
  reg seq_init_busy;
  reg seq_quiesced;
  reg seq_tim_load;
  reg [1:0] seq_tim_sel;
  reg [4:0] seq_mrw_idx;
  reg seq_mrr_valid;
  reg [7:0] seq_mrr_data;
  reg seq_init_done;
  reg seq_freq_busy = 1'b0;
  reg seq_freq_done = 1'b0;
  reg seq_freq_err = 1'b0;
  reg [1:0] seq_freq_cause = 2'd0;
  reg phy_fault;
  reg txq_rq_empty;
  reg txq_wq_empty;
  reg traffic_idle = 1'b1;
  reg phy_wr_valid;
  reg sch_row_hit_any;
  reg [1:0] phy_cmd_valid;
  reg [7:0] phy_cmd_code;
  reg [1:0] phy_cmd_rank;
  reg [1:0] phy_cmd_bl32;
  reg [15:0] phy_wr_mask;
  reg [7:0] axi_rd_waste_valid;
  reg [55:0] axi_rd_waste;
  reg [7:0] axi_rlat_valid;
  reg [127:0] axi_rlat;
  reg [1:0] dp_ecc_ce;
  reg [1:0] dp_ecc_ue;

  ard_csr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .irq             (irq),
      .csr_bank_org    (csr_bank_org),
      .csr_two_ranks   (csr_two_ranks),
      .csr_map         (csr_map),
      .csr_bl32        (csr_bl32),
      .csr_ecc_en      (csr_ecc_en),
      .csr_row_bits    (csr_row_bits),
      .csr_ref_per_bank(csr_ref_per_bank),
      .csr_ecc_base    (csr_ecc_base),
      .csr_scrub_en      (csr_scrub_en),
      .csr_ecc_drain_after(csr_ecc_drain_after),
      .csr_scrub_init    (csr_scrub_init),
      .csr_scrub_start   (csr_scrub_start),
      .csr_scrub_end     (csr_scrub_end),
      .csr_scrub_interval(csr_scrub_interval),
      .csr_ecc_flush     (csr_ecc_flush),
      .scrub_init_busy   (scrub_init_busy),
      .scrub_init_done   (scrub_init_done),
      .ecc_flush_busy    (ecc_flush_busy),
      .dp_err_valid      (dp_err_valid),
      .dp_err_ue         (dp_err_ue),
      .dp_err_syndrome   (dp_err_syndrome),
      .dp_err_beat_addr  (dp_err_beat_addr),
      .dp_err_port       (dp_err_port),
      .dp_err_src        (dp_err_src),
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
      .csr_qos_class   (csr_qos_class),
      .csr_qos_max_rd  (csr_qos_max_rd),
      .csr_qos_deadline(csr_qos_deadline),
      .csr_qos_rate    (csr_qos_rate),
      .csr_qos_depth   (csr_qos_depth),
      .csr_tim_act     (csr_tim_act),
      .csr_init_start  (csr_init_start),
      .csr_quiesce_req (csr_quiesce_req),
      .csr_freq_start  (csr_freq_start),
      .csr_freq_target (csr_freq_target),
      .csr_freq_timeout(csr_freq_timeout),
      .csr_mrw_count   (csr_mrw_count),
      .csr_mrw_entry   (csr_mrw_entry),
      .seq_running     (seq_running),
      .seq_init_busy   (seq_init_busy),
      .seq_quiesced    (seq_quiesced),
      .seq_tim_load    (seq_tim_load),
      .seq_tim_sel     (seq_tim_sel),
      .seq_mrw_idx     (seq_mrw_idx),
      .seq_mrr_valid   (seq_mrr_valid),
      .seq_mrr_data    (seq_mrr_data),
      .seq_init_done   (seq_init_done),
      .seq_freq_busy   (seq_freq_busy),
      .seq_freq_done   (seq_freq_done),
      .seq_freq_err    (seq_freq_err),
      .seq_freq_cause  (seq_freq_cause),
      .phy_fault       (phy_fault),
      .txq_rq_empty    (txq_rq_empty),
      .txq_wq_empty    (txq_wq_empty),
      .traffic_idle    (traffic_idle),
      .sch_row_hit_any (sch_row_hit_any),
      .phy_cmd_valid   (phy_cmd_valid),
      .phy_cmd_code    (phy_cmd_code),
      .phy_cmd_rank    (phy_cmd_rank),
      .phy_cmd_bl32    (phy_cmd_bl32),
      .phy_wr_valid    (phy_wr_valid),
      .phy_wr_mask     (phy_wr_mask),
      .axi_rd_waste_valid(axi_rd_waste_valid),
      .axi_rd_waste    (axi_rd_waste),
      .axi_rlat_valid  (axi_rlat_valid),
      .axi_rlat        (axi_rlat),
      .dp_ecc_ce       (dp_ecc_ce),
      .dp_ecc_ue       (dp_ecc_ue)
  );

  // Clock and cycle count
  integer cycle;
  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  integer pass_count;
  integer fail_count;
  integer seed;

  task automatic check(input cond, input [8*72-1:0] what);
    if (cond) pass_count = pass_count + 1;
    else begin
      fail_count = fail_count + 1;
      if (fail_count < 30) $display("FAIL @%0d: %0s", cycle, what);
    end
  endtask

  task automatic check_eq(input [31:0] got, input [31:0] exp, input [11:0] addr,
                          input [8*40-1:0] what);
    if (got === exp) pass_count = pass_count + 1;
    else begin
      fail_count = fail_count + 1;
      if (fail_count < 30)
        $display(
            "FAIL @%0d: %0s at 0x%03h: got 0x%08h expected 0x%08h", cycle, what, addr, got, exp
        );
    end
  endtask

  // Register model
  reg [31:0] model_value[0:NWORD-1];
  reg [31:0] model_rw_bits[0:NWORD-1];
  integer model_kind[0:NWORD-1];
  reg [1:0] model_active_set;
  reg model_phy_fault;
  reg model_mrr_valid;
  reg count_known;
  reg [7:0] model_mrr_data;
  reg model_init_done;
  reg model_log_valid;
  reg model_log_overflow;
  reg [29:0] model_log_addr;
  reg [7:0] model_log_syn;
  reg model_log_ue;
  reg [2:0] model_log_port;
  reg [1:0] model_log_src;
  reg [31:0] model_ce_count;
  reg [31:0] model_ue_count;

  // Test plan's timing set per field: 575, 400 and 200 MHz
  function automatic [15:0] tset_reset(input integer set, input integer field);
    reg [15:0] col[0:2];
    begin
      case (field)
        ARD_T_RCD, ARD_T_RPPB: begin
          col[0] = 11;
          col[1] = 8;
          col[2] = 4;
        end
        ARD_T_RPAB: begin
          col[0] = 13;
          col[1] = 9;
          col[2] = 5;
        end
        ARD_T_RAS: begin
          col[0] = 25;
          col[1] = 17;
          col[2] = 9;
        end
        ARD_T_RC: begin
          col[0] = 35;
          col[1] = 24;
          col[2] = 12;
        end
        ARD_T_RRDL, ARD_T_RRDS: begin
          col[0] = 3;
          col[1] = 2;
          col[2] = 1;
        end
        ARD_T_FAW: begin
          col[0] = 12;
          col[1] = 8;
          col[2] = 4;
        end
        ARD_T_CCDL: begin
          col[0] = 4;
          col[1] = 4;
          col[2] = 4;
        end
        ARD_T_CCDS: begin
          col[0] = 2;
          col[1] = 2;
          col[2] = 2;
        end
        ARD_T_WTRL: begin
          col[0] = 6;
          col[1] = 4;
          col[2] = 2;
        end
        ARD_T_WTRS: begin
          col[0] = 4;
          col[1] = 3;
          col[2] = 2;
        end
        ARD_T_RTW: begin
          col[0] = 12;
          col[1] = 10;
          col[2] = 7;
        end
        ARD_T_WR: begin
          col[0] = 20;
          col[1] = 14;
          col[2] = 7;
        end
        ARD_T_RTP: begin
          col[0] = 5;
          col[1] = 3;
          col[2] = 2;
        end
        ARD_T_CCDMW: begin
          col[0] = 16;
          col[1] = 16;
          col[2] = 16;
        end
        ARD_T_RKRD, ARD_T_RKWR: begin
          col[0] = 2;
          col[1] = 2;
          col[2] = 2;
        end
        ARD_T_RFCAB: begin
          col[0] = 162;
          col[1] = 112;
          col[2] = 56;
        end
        ARD_T_RFCPB: begin
          col[0] = 81;
          col[1] = 56;
          col[2] = 28;
        end
        ARD_T_PBR2PBR: begin
          col[0] = 52;
          col[1] = 36;
          col[2] = 18;
        end
        ARD_T_REFI: begin
          col[0] = 2244;
          col[1] = 1561;
          col[2] = 780;
        end
        ARD_T_REFIPB: begin
          col[0] = 280;
          col[1] = 195;
          col[2] = 97;
        end
        ARD_T_XP: begin
          col[0] = 5;
          col[1] = 3;
          col[2] = 2;
        end
        ARD_T_XSR: begin
          col[0] = 166;
          col[1] = 115;
          col[2] = 58;
        end
        ARD_T_SR: begin
          col[0] = 9;
          col[1] = 6;
          col[2] = 3;
        end
        ARD_T_MRW: begin
          col[0] = 6;
          col[1] = 4;
          col[2] = 2;
        end
        ARD_T_MRD: begin
          col[0] = 9;
          col[1] = 6;
          col[2] = 3;
        end
        ARD_T_RDLAT: begin
          col[0] = 17;
          col[1] = 13;
          col[2] = 9;
        end
        ARD_T_WDLAT: begin
          col[0] = 7;
          col[1] = 5;
          col[2] = 4;
        end
        default: begin
          col[0] = 0;
          col[1] = 0;
          col[2] = 0;
        end
      endcase
      tset_reset = col[set];
    end
  endfunction

  task automatic model_define(input [11:0] addr, input integer kind, input [31:0] reset_value,
                              input [31:0] rw_bits);
    model_kind[addr>>2] = kind;
    model_value[addr>>2] = reset_value;
    model_rw_bits[addr>>2] = rw_bits;
  endtask

  task automatic model_reset;
    integer word;
    integer port;
    integer set;
    integer field;
    for (word = 0; word < NWORD; word = word + 1) begin
      model_kind[word] = K_UNDEF;
      model_value[word] = 32'd0;
      model_rw_bits[word] = 32'd0;
    end
    model_define(ARD_REG_ID, K_CONST, ARD_ID_VALUE, 0);
    model_define(ARD_REG_VERSION, K_CONST, ARD_VERSION_VALUE, 0);
    model_define(ARD_REG_CTRL, K_CTRL, 0, 32'h0000_0032);
    model_define(ARD_REG_STATUS, K_STATUS, 0, 0);
    model_define(ARD_REG_CFG, K_STATIC, ARD_CFG_RESET, 32'h0001_1FF7);
    model_define(ARD_REG_ECC_BASE, K_STATIC, 32'h01C0_0000, 32'h07FF_FFFF);
    model_define(ARD_REG_PAGE, K_RW, 32'h0040_0000, 32'hFFFF_0003);
    model_define(ARD_REG_SCHED, K_RW, ARD_SCHED_RESET, 32'h00FF_3F3F);
    model_define(ARD_REG_REF, K_RW, ARD_REF_RESET, 32'h0000_010F);
    model_define(ARD_REG_PWR, K_RW, 0, 32'hFFFF_FFFF);
    model_define(ARD_REG_AGE, K_RW, ARD_AGE_RESET, 32'h0000_0FFF);
    model_define(ARD_REG_SEQ, K_RW, 0, 32'h0000_003F);
    model_define(ARD_REG_INT_STATUS, K_W1C, 0, 32'h0000_003F);
    model_define(ARD_REG_INT_ENABLE, K_RW, 0, 32'h0000_003F);
    model_define(ARD_REG_MRR_DATA, K_MRR, 0, 0);
    model_define(ARD_REG_FREQ, K_RW, ARD_FREQ_RESET, 32'h0000_FFFF);
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      model_define(ARD_REG_QOS_BASE + port * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, K_RW, 0,
                   32'h0000_FF03);
      model_define(ARD_REG_QOS_BASE + port * ARD_REG_QOS_STRIDE + ARD_QOS_DEADLINE, K_RW, 256,
                   32'h0000_0FFF);
      model_define(ARD_REG_QOS_BASE + port * ARD_REG_QOS_STRIDE + ARD_QOS_TOKEN, K_RW,
                   32'h0010_0000, 32'h00FF_FFFF);
    end
    for (set = 0; set < ARD_NSET; set = set + 1) begin
      for (field = 0; field < ARD_TIM_N; field = field + 1) begin
        model_define(ARD_REG_TSET_BASE + set * ARD_REG_TSET_STRIDE + field * 4, K_RW, {
                     16'd0, tset_reset(set, field)}, 32'h0000_FFFF);
      end
    end
    for (field = 0; field < ARD_MRW_N; field = field + 1) begin
      model_define(ARD_REG_MRW_BASE + field * 4, K_RW, 0, 32'hFFFF_FF07);
    end
    model_define(ARD_REG_ECC_CTRL, K_ECCCTRL, ARD_ECC_CTRL_RESET, 32'h0000_0F01);
    model_define(ARD_REG_SCRUB_START, K_RW, 0, 32'h07FF_FFFF);
    model_define(ARD_REG_SCRUB_END, K_RW, 0, 32'h07FF_FFFF);
    model_define(ARD_REG_SCRUB_RATE, K_RW, ARD_SCRUB_RATE_RESET, 32'h00FF_FFFF);
    model_define(ARD_REG_ERR_ADDR, K_ERRLOG, 0, 0);
    model_define(ARD_REG_ERR_INFO, K_ERRLOG, 0, 0);
    model_define(ARD_REG_ERR_CE_COUNT, K_ERRLOG, 0, 0);
    model_define(ARD_REG_ERR_UE_COUNT, K_ERRLOG, 0, 0);
    model_init_done = 1'b0;
    model_log_valid = 1'b0;
    model_log_overflow = 1'b0;
    model_log_addr = 0;
    model_log_syn = 0;
    model_log_ue = 0;
    model_log_port = 0;
    model_log_src = 0;
    model_ce_count = 0;
    model_ue_count = 0;
    model_define(ARD_REG_CNT_CTRL, K_CNTCTRL, 0, 32'h0000_0002);
    for (field = 1; field < 28; field = field + 1) begin
      model_define(ARD_REG_CNT_CTRL + field * 4, K_COUNT, 0, 0);
    end
    for (field = 0; field < 8; field = field + 1) begin
      model_define(ARD_REG_CNT_RT_LATE_BASE + field * 4, K_COUNT, 0, 0);
      model_define(ARD_REG_CNT_RT_BOUND_BASE + field * 4, K_RW, 32'h0000_FFFF, 32'h0000_FFFF);
    end
    model_active_set = 2'd0;
    count_known = 1'b0;
    model_phy_fault = 1'b0;
    model_mrr_valid = 1'b0;
    model_mrr_data = 8'd0;
  endtask

  function automatic [31:0] strobe_bits(input [3:0] strb);
    strobe_bits = {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // Expected read value of a word from the model and the inputs
  function automatic [31:0] model_read(input [11:0] addr);
    integer word;
    word = addr >> 2;
    case (model_kind[word])
      K_STATUS: begin
        model_read = (seq_running << ARD_STATUS_RUNNING) | (seq_init_busy << ARD_STATUS_INIT_BUSY) |
            (seq_quiesced << ARD_STATUS_QUIESCED) | (model_active_set << ARD_STATUS_ACTIVE_SET_LSB) |
            (model_phy_fault << ARD_STATUS_PHY_FAULT) | (txq_rq_empty << ARD_STATUS_RQ_EMPTY) |
            (txq_wq_empty << ARD_STATUS_WQ_EMPTY);
      end
      K_MRR: model_read = {23'd0, model_mrr_valid, model_mrr_data};
      K_ECCCTRL: begin
        model_read = model_value[word] | (scrub_init_busy << ARD_ECC_CTRL_INIT_BUSY) |
            (model_init_done << ARD_ECC_CTRL_INIT_DONE) | (ecc_flush_busy << ARD_ECC_CTRL_FLUSH_BUSY);
      end
      K_ERRLOG: begin
        case (addr)
          ARD_REG_ERR_ADDR: model_read = {2'd0, model_log_addr};
          ARD_REG_ERR_INFO: begin
            model_read = (model_log_valid << ARD_ERR_INFO_VALID) |
                (model_log_overflow << ARD_ERR_INFO_OVERFLOW) |
                (model_log_syn << ARD_ERR_INFO_SYNDROME_LSB) | (model_log_ue << ARD_ERR_INFO_UE) |
                (model_log_src << ARD_ERR_INFO_SOURCE_LSB) | (model_log_port << ARD_ERR_INFO_PORT_LSB);
          end
          ARD_REG_ERR_CE_COUNT: model_read = model_ce_count;
          default: model_read = model_ue_count;
        endcase
      end
      K_ZERO, K_UNDEF: model_read = 32'd0;
      default: model_read = model_value[word];
    endcase
  endfunction

  // Apply an accepted write to the model
  task automatic model_write(input [11:0] addr, input [31:0] data, input [3:0] strb);
    integer word;
    reg [31:0] bits;
    word = addr >> 2;
    bits = strobe_bits(strb) & model_rw_bits[word];
    case (model_kind[word])
      K_RW, K_STATIC, K_CTRL, K_CNTCTRL, K_ECCCTRL: begin
        model_value[word] = (model_value[word] & ~bits) | (data & bits);
      end
      K_W1C:   model_value[word] = model_value[word] & ~(data & strobe_bits(strb));
      default: ;
    endcase
    if (addr == ARD_REG_CTRL && strb[0] && data[ARD_CTRL_INIT_START]) begin
      model_phy_fault = 1'b0;
      model_mrr_valid = 1'b0;
    end
    if (addr == ARD_REG_CTRL && strb[1] && data[ARD_CTRL_ECC_FLUSH]) model_flush_pulses++;
    if (addr == ARD_REG_ECC_CTRL && strb[0] && data[ARD_ECC_CTRL_INIT_START]) begin
      model_init_done = 1'b0;
      model_init_pulses++;
    end
    if (addr == ARD_REG_ECC_CTRL && strb[0] && data[ARD_ECC_CTRL_CNT_CLEAR]) begin
      model_ce_count = 0;
      model_ue_count = 0;
    end
    if (addr == ARD_REG_ERR_INFO && strb[3] && data[ARD_ERR_INFO_VALID]) begin
      model_log_valid = 1'b0;
      model_log_overflow = 1'b0;
    end
  endtask

  // APB transfers; the access cycle is returned for counter checks
  integer apb_access_cycle;

  task automatic apb_xfer(input write, input [11:0] addr, input [31:0] data, input [3:0] strb,
                          output [31:0] rdata, output err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'd0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    apb_access_cycle = cycle;
    rdata = prdata;
    err = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // A write and a read with no idle cycle between them, so the read's setup phase is the cycle after
  // the write's access phase
  task automatic apb_write_read(input [11:0] waddr, input [31:0] wdata, input [3:0] wstrb,
                                input [11:0] raddr, output [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = waddr;
    pwdata = wdata;
    pstrb = wstrb;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    check(pslverr === 1'b0, "back-to-back write PSLVERR");
    model_write(waddr, wdata, wstrb);
    @(negedge clk);
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = raddr;
    pwdata = 32'd0;
    pstrb = 4'd0;
    @(negedge clk);
    penable = 1'b1;
    while (!pready) @(negedge clk);
    check(pslverr === 1'b0, "back-to-back read PSLVERR");
    rdata = prdata;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic reg_write(input [11:0] addr, input [31:0] data, input [3:0] strb, input exp_err);
    reg [31:0] rdata;
    reg err;
    apb_xfer(1'b1, addr, data, strb, rdata, err);
    check(err === exp_err, "write PSLVERR");
    if (err !== exp_err) $display("  write 0x%03h err %b expected %b", addr, err, exp_err);
    if (!exp_err) model_write(addr, data, strb);
  endtask

  task automatic reg_read_check(input [11:0] addr);
    reg [31:0] rdata;
    reg err;
    reg exp_err;
    exp_err = (addr[1:0] != 2'b00) || (model_kind[addr>>2] == K_UNDEF);
    apb_xfer(1'b0, addr, 32'd0, 4'd0, rdata, err);
    check(err === exp_err, "read PSLVERR");
    if (err !== exp_err) $display("  read 0x%03h err %b expected %b", addr, err, exp_err);
    if (!exp_err && (model_kind[addr>>2] != K_COUNT || count_known)) begin
      check_eq(rdata, model_read(addr), addr, "read value");
    end
  endtask

  // Clear ECC_EN a given number of cycles after one busy cycle of the data path. The interface
  // specification accepts the write only if the setup cycle and the 8 cycles before it were idle.
  task automatic ecc_clear_after_busy(input integer gap);
    reg [31:0] word;
    integer setup_cycle;
    integer busy_cycle;
    @(negedge clk);
    traffic_idle = 1'b0;
    @(posedge clk);
    busy_cycle = cycle;
    @(negedge clk);
    traffic_idle = 1'b1;
    repeat (gap) @(negedge clk);
    word = model_value[ARD_REG_CFG>>2];
    setup_cycle = cycle + 1;
    reg_write(ARD_REG_CFG, word & ~(32'd1 << ARD_CFG_ECC_EN), 4'hF, (setup_cycle - busy_cycle) <= 8);
    if ((setup_cycle - busy_cycle) > 8) reg_write(ARD_REG_CFG, word, 4'hF, 1'b0);
  endtask

  // Compare every output field with the model
  task automatic check_outputs;
    integer port;
    reg [31:0] word;
    word = model_value[ARD_REG_CFG>>2];
    check(
        csr_bank_org === word[ARD_CFG_BANK_ORG_LSB+:2] && csr_two_ranks === word[ARD_CFG_TWO_RANKS] &&
              csr_map === word[ARD_CFG_MAP_LSB+:2] && csr_bl32 === word[ARD_CFG_BL32] &&
              csr_ecc_en === word[ARD_CFG_ECC_EN] &&
              csr_row_bits === word[ARD_CFG_ROW_BITS_LSB+:ARD_CFG_ROW_BITS_W] &&
              csr_ref_per_bank === word[ARD_CFG_REF_PER_BANK],
        "CFG outputs");
    check(csr_ecc_base === model_value[ARD_REG_ECC_BASE>>2][26:0], "ECC_BASE output");
    check(csr_scrub_en === model_value[ARD_REG_ECC_CTRL>>2][ARD_ECC_CTRL_SCRUB_EN] &&
              csr_ecc_drain_after ===
                  model_value[ARD_REG_ECC_CTRL>>2][ARD_ECC_CTRL_DRAIN_AFTER_LSB+:ARD_ECC_CTRL_DRAIN_AFTER_W] &&
              csr_scrub_start === model_value[ARD_REG_SCRUB_START>>2][26:0] &&
              csr_scrub_end === model_value[ARD_REG_SCRUB_END>>2][26:0] &&
              csr_scrub_interval === model_value[ARD_REG_SCRUB_RATE>>2][23:0],
          "scrub outputs");
    word = model_value[ARD_REG_PAGE>>2];
    check(
        csr_page_policy === word[ARD_PAGE_POLICY_LSB+:2] && csr_page_timer === word[ARD_PAGE_TIMER_LSB+:16],
        "PAGE outputs");
    word = model_value[ARD_REG_SCHED>>2];
    check(
        csr_wr_hi === word[ARD_SCHED_WR_HI_LSB+:6] && csr_wr_lo === word[ARD_SCHED_WR_LO_LSB+:6] &&
              csr_rank_group === word[ARD_SCHED_RANK_GROUP_LSB+:8],
        "SCHED outputs");
    word = model_value[ARD_REG_REF>>2];
    check(csr_ref_limit === word[ARD_REF_LIMIT_LSB+:4] && csr_ref_en === word[ARD_REF_EN],
          "REF outputs");
    word = model_value[ARD_REG_PWR>>2];
    check(
        csr_pd_idle === word[ARD_PWR_PD_IDLE_LSB+:16] && csr_sr_idle === word[ARD_PWR_SR_IDLE_LSB+:16],
        "PWR outputs");
    check(csr_age_limit === model_value[ARD_REG_AGE>>2][11:0], "AGE output");
    check(csr_mrw_count === model_value[ARD_REG_SEQ>>2][ARD_SEQ_MRW_COUNT_LSB+:6], "SEQ output");
    check(csr_freq_timeout === model_value[ARD_REG_FREQ>>2][ARD_FREQ_TIMEOUT_LSB+:16], "FREQ output");
    word = model_value[ARD_REG_CTRL>>2];
    check(
        csr_quiesce_req === word[ARD_CTRL_QUIESCE] && csr_freq_target === word[ARD_CTRL_FREQ_TARGET_LSB+:2],
        "CTRL outputs");
    for (port = 0; port < ARD_NPORT; port = port + 1) begin
      word = model_value[(ARD_REG_QOS_BASE+port*ARD_REG_QOS_STRIDE+ARD_QOS_CFG)>>2];
      check(
          csr_qos_class[port*2+:2] === word[ARD_QOS_CLASS_LSB+:2] &&
                csr_qos_max_rd[port*8+:8] === word[ARD_QOS_MAX_RD_LSB+:8],
          "QoS CFG outputs");
      word = model_value[(ARD_REG_QOS_BASE+port*ARD_REG_QOS_STRIDE+ARD_QOS_DEADLINE)>>2];
      check(csr_qos_deadline[port*12+:12] === word[11:0], "QoS DEADLINE output");
      word = model_value[(ARD_REG_QOS_BASE+port*ARD_REG_QOS_STRIDE+ARD_QOS_TOKEN)>>2];
      check(
          csr_qos_rate[port*16+:16] === word[ARD_QOS_RATE_LSB+:16] &&
                csr_qos_depth[port*8+:8] === word[ARD_QOS_DEPTH_LSB+:8],
          "QoS TOKEN outputs");
    end
    // irq shows the interrupt registers as they stood in the cycle before
    @(negedge clk);
    check(irq === |(model_value[ARD_REG_INT_STATUS>>2] & model_value[ARD_REG_INT_ENABLE>>2]),
          "irq level");
  endtask

  // Active set against the model's copy of set s
  task automatic check_active(input integer set);
    integer field;
    reg ok;
    ok = 1'b1;
    for (field = 0; field < ARD_TIM_N; field = field + 1) begin
      if (csr_tim_act[field*16+:16] !== model_value[(ARD_REG_TSET_BASE + set * ARD_REG_TSET_STRIDE + field * 4)>>2][15:0])
        ok = 1'b0;
    end
    check(ok, "active timing set");
  endtask

  task automatic tim_load(input [1:0] set);
    @(negedge clk);
    seq_tim_load = 1'b1;
    seq_tim_sel  = set;
    @(negedge clk);
    seq_tim_load = 1'b0;
    if (set != 2'd3) model_active_set = set;
  endtask

  task automatic pulse_input(input integer which);
    @(negedge clk);
    case (which)
      0: phy_fault = 1'b1;
      1: seq_init_done = 1'b1;
      default: ;
    endcase
    @(negedge clk);
    phy_fault = 1'b0;
    seq_init_done = 1'b0;
    if (which == 0) begin
      model_value[ARD_REG_INT_STATUS>>2][ARD_INT_PHY_FAULT] = 1'b1;
      model_phy_fault = 1'b1;
    end else begin
      model_value[ARD_REG_INT_STATUS>>2][ARD_INT_INIT_DONE] = 1'b1;
    end
  endtask

  // Pulse monitors
  integer init_pulses;
  integer freq_pulses;
  integer flush_pulses = 0;
  integer scrub_init_pulses = 0;
  integer model_flush_pulses = 0;
  integer model_init_pulses = 0;
  always @(posedge clk) begin
    if (rst_n && csr_ecc_flush) flush_pulses <= flush_pulses + 1;
    if (rst_n && csr_scrub_init) scrub_init_pulses <= scrub_init_pulses + 1;
  end

  // One cycle of decode events, applied to the log model
  task automatic err_event(input [1:0] valid, input [1:0] ue);
    @(negedge clk);
    dp_err_valid = valid;
    dp_err_ue = ue;
    dp_err_syndrome = $urandom;
    dp_err_beat_addr = {$urandom};
    dp_err_port = $urandom;
    dp_err_src = $urandom % 3;
    for (int k = 0; k < 2; k++) begin
      if (valid[k]) begin
        if (ue[k]) begin
          model_ue_count = model_ue_count + 1;
          model_value[ARD_REG_INT_STATUS>>2][ARD_INT_ECC_UE] = 1'b1;
        end else begin
          model_ce_count = model_ce_count + 1;
          model_value[ARD_REG_INT_STATUS>>2][ARD_INT_ECC_CE] = 1'b1;
        end
        if (!model_log_valid) begin
          model_log_valid = 1'b1;
          model_log_addr = {dp_err_beat_addr, k[0]};
          model_log_syn = dp_err_syndrome[k*8+:8];
          model_log_ue = ue[k];
          model_log_port = dp_err_port;
          model_log_src = dp_err_src;
        end else begin
          model_log_overflow = 1'b1;
        end
      end
    end
    @(negedge clk);
    dp_err_valid = 2'b00;
    repeat (2) @(negedge clk);
  endtask
  reg init_seen_q;
  always @(posedge clk) begin
    if (rst_n && csr_init_start) init_pulses <= init_pulses + 1;
    if (rst_n && csr_freq_start) freq_pulses <= freq_pulses + 1;
    init_seen_q <= csr_init_start;
    if (init_seen_q && csr_init_start) begin
      fail_count = fail_count + 1;
      $display("FAIL @%0d: init start longer than one cycle", cycle);
    end
  end

  // Random taps while ev_drive is set, quiet and idle otherwise. The ECC word flags can also be
  // set by a directed case.
  reg ev_drive;
  reg [1:0] ecc_ce_force = 2'd0;
  reg [1:0] ecc_ue_force = 2'd0;
  always @(negedge clk) begin
    phy_cmd_valid = 2'd0;
    phy_wr_valid = 1'b0;
    axi_rd_waste_valid = 8'd0;
    axi_rlat_valid = 8'd0;
    dp_ecc_ce = ecc_ce_force;
    dp_ecc_ue = ecc_ue_force;
    if (ev_drive) begin
      if (($urandom % (seq_running ? 1500 : 20)) == 0) seq_running = !seq_running;
      if (($urandom % 8) == 0) txq_rq_empty = ($urandom % 4) == 0;
      if (($urandom % 8) == 0) txq_wq_empty = ($urandom % 4) == 0;
      if (($urandom % 4) == 0) sch_row_hit_any = $urandom;
      // A column command in slot 0, a row command in slot 1
      if (($urandom % 9) == 0) begin
        phy_cmd_valid[0] = 1'b1;
        phy_cmd_code[3:0] = (($urandom % 3) == 0) ? ARD_CMD_RD : (($urandom % 2) ? ARD_CMD_WR : ARD_CMD_MWR);
        phy_cmd_rank[0] = $urandom;
        phy_cmd_bl32[0] = $urandom;
      end
      // Refresh and self-refresh are rare, so that every idle cause gets its share
      if (($urandom % 6) == 0) begin
        phy_cmd_valid[1] = 1'b1;
        case ($urandom % 400)
          0: phy_cmd_code[7:4] = (($urandom % 2) == 0) ? ARD_CMD_REFAB : ARD_CMD_REFPB;
          1: phy_cmd_code[7:4] = (($urandom % 4) == 0) ? ARD_CMD_SRE : ARD_CMD_PDX;
          2: phy_cmd_code[7:4] = (($urandom % 2) == 0) ? ARD_CMD_SRX : ARD_CMD_PDE;
          10, 11, 12: phy_cmd_code[7:4] = ARD_CMD_PDE;
          13, 14, 15, 16, 17, 18, 19, 20, 21, 22: phy_cmd_code[7:4] = ARD_CMD_PRE;
          default: phy_cmd_code[7:4] = ARD_CMD_ACT;
        endcase
        phy_cmd_rank[1] = $urandom;
      end
      phy_wr_valid = ($urandom % 3) == 0;
      phy_wr_mask = (($urandom % 2) == 0) ? 16'd0 : 16'($urandom);
      for (int p = 0; p < 8; p++) begin
        axi_rd_waste_valid[p] = ($urandom % 9) == 0;
        axi_rd_waste[p*7+:7] = $urandom % 127;
        axi_rlat_valid[p] = ($urandom % 11) == 0;
        axi_rlat[p*16+:16] = (($urandom % 4) == 0) ? 16'($urandom) : 16'($urandom % 400);
      end
      for (int k = 0; k < 2; k++) begin
        case ($urandom % 8)
          0, 1, 2: dp_ecc_ce[k] = 1'b1;
          3: dp_ecc_ue[k] = 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Reference model of the counters, written from the specification: the category and the events
  // of every cycle, by the cycle in which the taps are on the block's inputs
  localparam MCYC = 32768;
  reg [2:0] m_cat[0:MCYC-1];
  reg [4:0] m_wr_waste[0:MCYC-1];
  reg [9:0] m_rd_waste[0:MCYC-1];
  reg m_bl32[0:MCYC-1];
  reg [1:0] m_rd[0:MCYC-1];
  reg [1:0] m_wr[0:MCYC-1];
  reg [1:0] m_act[0:MCYC-1];
  reg [1:0] m_ref[0:MCYC-1];
  reg [1:0] m_ce[0:MCYC-1];
  reg [1:0] m_ue[0:MCYC-1];
  reg [7:0] m_rt[0:MCYC-1];
  reg [127:0] m_lat[0:MCYC-1];
  int m_rd_busy = 0, m_wr_busy = 0, m_rf[2] = '{0, 0}, m_turn = 0;
  bit m_sr[2] = '{0, 0};
  bit m_last_wr = 0;
  bit m_was_empty = 1;

  function automatic int tim(input int f);
    return int'(csr_tim_act[f*16+:16]);
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      m_rd_busy = 0;
      m_was_empty = 1;
      m_wr_busy = 0;
      m_rf = '{0, 0};
      m_sr = '{0, 0};
      m_turn = 0;
      m_last_wr = 0;
    end else begin
      automatic bit rd = 0, wr = 0, bl = 0, ref_cmd = 0;
      automatic int nrd = 0, nwr = 0, nact = 0, nref = 0;
      automatic int rf_new[2] = '{0, 0};
      automatic bit sre[2] = '{0, 0}, srx[2] = '{0, 0};
      automatic int c = cycle % MCYC;
      automatic int wsum = 0, rsum = 0;
      for (int k = 0; k < 2; k++) begin
        if (phy_cmd_valid[k]) begin
          automatic int code = phy_cmd_code[k*4+:4];
          automatic int r = phy_cmd_rank[k];
          automatic int load = 0;
          if (code == ARD_CMD_RD) begin
            rd = 1;
            nrd++;
            bl = phy_cmd_bl32[k];
          end else if (code == ARD_CMD_WR || code == ARD_CMD_MWR) begin
            wr = 1;
            nwr++;
            bl = phy_cmd_bl32[k];
          end else if (code == ARD_CMD_ACT) nact++;
          else if (code == ARD_CMD_REFAB) begin
            nref++;
            load = tim(ARD_T_RFCAB);
          end else if (code == ARD_CMD_REFPB) begin
            nref++;
            load = tim(ARD_T_RFCPB);
          end else if (code == ARD_CMD_SRE) sre[r] = 1;
          else if (code == ARD_CMD_SRX) begin
            srx[r] = 1;
            load = tim(ARD_T_XSR);
          end
          if (code == ARD_CMD_REFAB || code == ARD_CMD_REFPB || code == ARD_CMD_SRE ||
              code == ARD_CMD_SRX)
            ref_cmd = 1;
          if (load > rf_new[r]) rf_new[r] = load;
        end
      end
      // Category of this cycle
      if (rd || m_rd_busy > 0) m_cat[c] = 0;
      else if (wr || m_wr_busy > 0) m_cat[c] = 1;
      else if (!seq_running) m_cat[c] = 2;
      else if (txq_rq_empty && txq_wq_empty) m_cat[c] = 6;
      else if (ref_cmd || m_rf[0] > 0 || m_rf[1] > 0 || m_sr[0] || m_sr[1]) m_cat[c] = 2;
      else if (m_turn > 0 && (m_last_wr ? !txq_rq_empty : !txq_wq_empty)) m_cat[c] = 3;
      else if (!sch_row_hit_any && !m_was_empty) m_cat[c] = 4;
      else m_cat[c] = 5;
      m_was_empty = txq_rq_empty && txq_wq_empty;
      // Events and bytes of this cycle
      for (int b = 0; b < 16; b++) if (phy_wr_valid && phy_wr_mask[b]) wsum++;
      for (int p = 0; p < 8; p++) if (axi_rd_waste_valid[p]) rsum += axi_rd_waste[p*7+:7];
      m_wr_waste[c] = wsum;
      m_rd_waste[c] = rsum;
      m_bl32[c] = csr_bl32;
      m_rd[c] = nrd;
      m_wr[c] = nwr;
      m_act[c] = nact;
      m_ref[c] = nref;
      // Count the failing words of the beat
      m_ce[c] = 2'($countones(dp_ecc_ce));
      m_ue[c] = 2'($countones(dp_ecc_ue));
      for (int p = 0; p < 8; p++) m_rt[c][p] = axi_rlat_valid[p] && csr_qos_class[p*2+:2] == 2;
      m_lat[c] = axi_rlat;
      // Windows for the next cycle
      if (rd) m_rd_busy = bl ? 3 : 1;
      else if (m_rd_busy > 0) m_rd_busy--;
      if (wr) m_wr_busy = bl ? 3 : 1;
      else if (m_wr_busy > 0) m_wr_busy--;
      for (int r = 0; r < 2; r++) begin
        if (rf_new[r] > 0 && rf_new[r] - 1 >= m_rf[r]) m_rf[r] = rf_new[r] - 1;
        else if (m_rf[r] > 0) m_rf[r]--;
        if (sre[r]) m_sr[r] = 1;
        else if (srx[r]) m_sr[r] = 0;
      end
      if (wr) begin
        m_turn = tim(ARD_T_WDLAT) + (bl ? 4 : 2) + tim(ARD_T_WTRL) - 1;
        m_last_wr = 1;
      end else if (rd) begin
        m_turn = tim(ARD_T_RTW) - 1;
        m_last_wr = 0;
      end else if (m_turn > 0) m_turn--;
    end
  end

  // Fill the counter words of the register model from the cycles a window counts: the taps of
  // cycles A - 1 to B - 2 for FREEZE written 0 at access cycle A and 1 at access cycle B
  task automatic model_counters(input int a, input int b);
    int cat_n[7];
    longint waste[4];
    longint ev[6];
    int rt_max[8];
    int rt_late[8];
    for (int k = 0; k < 7; k++) cat_n[k] = 0;
    for (int k = 0; k < 4; k++) waste[k] = 0;
    for (int k = 0; k < 6; k++) ev[k] = 0;
    for (int p = 0; p < 8; p++) begin
      rt_max[p]  = 0;
      rt_late[p] = 0;
    end
    for (int t = a - 1; t <= b - 2; t++) begin
      automatic int c = t % MCYC;
      cat_n[m_cat[c]]++;
      waste[m_bl32[c] ? 2 : 0] += m_wr_waste[c];
      waste[m_bl32[c] ? 3 : 1] += m_rd_waste[c];
      ev[0] += m_rd[c];
      ev[1] += m_wr[c];
      ev[2] += m_act[c];
      ev[3] += m_ref[c];
      ev[4] += m_ce[c];
      ev[5] += m_ue[c];
      for (int p = 0; p < 8; p++) begin
        if (m_rt[c][p]) begin
          automatic int lat = m_lat[c][p*16+:16];
          if (lat > rt_max[p]) rt_max[p] = lat;
          if (lat > int'(model_value[(ARD_REG_CNT_RT_BOUND_BASE>>2)+p][15:0])) rt_late[p]++;
        end
      end
    end
    model_value[ARD_REG_CNT_TOTAL_LO>>2] = b - a;
    model_value[ARD_REG_CNT_TOTAL_HI>>2] = 0;
    model_value[ARD_REG_CNT_RD_DATA>>2] = cat_n[0];
    model_value[ARD_REG_CNT_WR_DATA>>2] = cat_n[1];
    model_value[ARD_REG_CNT_IDLE_REF>>2] = cat_n[2];
    model_value[ARD_REG_CNT_IDLE_TURN>>2] = cat_n[3];
    model_value[ARD_REG_CNT_IDLE_BANK>>2] = cat_n[4];
    model_value[ARD_REG_CNT_IDLE_CMD>>2] = cat_n[5];
    model_value[ARD_REG_CNT_IDLE_NOREQ>>2] = cat_n[6];
    model_value[ARD_REG_CNT_WASTE_WR_32>>2] = waste[0];
    model_value[ARD_REG_CNT_WASTE_RD_32>>2] = waste[1];
    model_value[ARD_REG_CNT_WASTE_WR_64>>2] = waste[2];
    model_value[ARD_REG_CNT_WASTE_RD_64>>2] = waste[3];
    model_value[ARD_REG_CNT_READS>>2] = ev[0];
    model_value[ARD_REG_CNT_WRITES>>2] = ev[1];
    model_value[ARD_REG_CNT_ACTS>>2] = ev[2];
    model_value[ARD_REG_CNT_REFS>>2] = ev[3];
    model_value[ARD_REG_CNT_ECC_CE>>2] = ev[4];
    model_value[ARD_REG_CNT_ECC_UE>>2] = ev[5];
    for (int p = 0; p < 8; p++) begin
      model_value[(ARD_REG_CNT_RT_LAT_BASE>>2)+p] = rt_max[p];
      model_value[(ARD_REG_CNT_RT_LATE_BASE>>2)+p] = rt_late[p];
    end
    $display("tb_csr: model window of %0d cycles: rd %0d wr %0d ref %0d turn %0d bank %0d cmd %0d noreq %0d",
             b - a, cat_n[0], cat_n[1], cat_n[2], cat_n[3], cat_n[4], cat_n[5], cat_n[6]);
  endtask

  // Read every counter word against the model
  task automatic check_counters();
    for (int w = 1; w < 28; w++) reg_read_check(ARD_REG_CNT_CTRL + w * 4);
    for (int p = 0; p < 8; p++) reg_read_check(ARD_REG_CNT_RT_LATE_BASE + p * 4);
  endtask

  // The seven categories add up to the total
  task automatic check_category_sum(input string what);
    reg [31:0] total;
    reg [31:0] sum;
    reg [31:0] word;
    reg err;
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_LO, 0, 0, total, err);
    sum = 0;
    for (int w = 3; w <= 9; w++) begin
      apb_xfer(1'b0, ARD_REG_CNT_CTRL + w * 4, 0, 0, word, err);
      sum += word;
    end
    check(sum == total, "categories add up to the total");
    $display("tb_csr: %0s: categories sum to %0d, total %0d", what, sum, total);
  endtask

  integer word;
  integer iter;
  integer set;
  integer field;
  integer unfreeze_cycle;
  integer freeze_cycle;
  reg [11:0] addr;
  reg [31:0] data;
  reg [31:0] rdata;
  reg [31:0] hi_word;
  reg err;
  reg [3:0] strb;

  initial begin
    pass_count = 0;
    fail_count = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_csr: seed %0d", seed);
    init_pulses = 0;
    freq_pulses = 0;
    init_seen_q = 1'b0;
    ev_drive = 1'b0;
    sch_row_hit_any = 0;
    phy_cmd_code = 0;
    phy_cmd_rank = 0;
    phy_cmd_bl32 = 0;
    phy_wr_mask = 0;
    axi_rd_waste = 0;
    axi_rlat = 0;
    psel = 0;
    penable = 0;
    pwrite = 0;
    paddr = 0;
    pwdata = 0;
    pstrb = 0;
    seq_running = 0;
    seq_init_busy = 0;
    seq_quiesced = 0;
    seq_tim_load = 0;
    seq_tim_sel = 0;
    seq_mrw_idx = 0;
    seq_mrr_valid = 0;
    seq_mrr_data = 0;
    seq_init_done = 0;
    phy_fault = 0;
    txq_rq_empty = 1;
    txq_wq_empty = 1;
    phy_wr_valid = 0;
    scrub_init_busy = 0;
    scrub_init_done = 0;
    ecc_flush_busy = 0;
    dp_err_valid = 0;
    dp_err_ue = 0;
    dp_err_syndrome = 0;
    dp_err_beat_addr = 0;
    dp_err_port = 0;
    dp_err_src = 0;
    rst_n = 0;
    model_reset();

    // Reset holds PREADY low
    repeat (3) @(negedge clk);
    check(pready === 1'b0, "PREADY low in reset");
    rst_n = 1;
    repeat (2) @(negedge clk);
    check(pready === 1'b1, "PREADY high after reset");

    // Reset values and address decode over the whole map
    $display("tb_csr: reset values and decode of %0d words", NWORD);
    for (word = 0; word < NWORD; word = word + 1) reg_read_check(word * 4);
    check_outputs();
    check_active(0);
    for (iter = 0; iter < 16; iter = iter + 1)
    reg_read_check(($urandom % NWORD) * 4 + 1 + ($urandom % 3));

    // Writes to every defined word: ones, zeros, random
    $display("tb_csr: full-word writes");
    for (iter = 0; iter < 3; iter = iter + 1) begin
      for (word = 0; word < NWORD; word = word + 1) begin
        if (model_kind[word] != K_UNDEF && model_kind[word] != K_CTRL && model_kind[word] != K_CNTCTRL &&
            model_kind[word] != K_W1C) begin
          data = (iter == 0) ? 32'hFFFF_FFFF : (iter == 1) ? 32'd0 : $urandom;
          reg_write(word * 4, data, 4'hF, 1'b0);
          reg_read_check(word * 4);
        end
      end
      check_outputs();
    end

    // Byte strobes
    $display("tb_csr: strobed writes");
    for (iter = 0; iter < 400; iter = iter + 1) begin
      word = $urandom % NWORD;
      if (model_kind[word] == K_RW || model_kind[word] == K_STATIC) begin
        strb = $urandom;
        reg_write(word * 4, $urandom, strb, 1'b0);
        reg_read_check(word * 4);
      end
    end
    check_outputs();

    // Undefined and unaligned writes are refused and change nothing
    $display("tb_csr: refused writes");
    for (iter = 0; iter < 200; iter = iter + 1) begin
      word = $urandom % NWORD;
      if (model_kind[word] == K_UNDEF) reg_write(word * 4, $urandom, 4'hF, 1'b1);
      else if (model_kind[word] == K_RW)
        reg_write(word * 4 + 1 + ($urandom % 3), $urandom, 4'hF, 1'b1);
    end
    for (word = 0; word < NWORD; word = word + 1) begin
      if (model_kind[word] == K_RW || model_kind[word] == K_STATIC) reg_read_check(word * 4);
    end

    // Static configuration while running
    $display("tb_csr: static configuration while running");
    seq_running = 1'b1;
    reg_write(ARD_REG_CFG, $urandom, 4'hF, 1'b1);
    reg_write(ARD_REG_ECC_BASE, $urandom, 4'hF, 1'b1);
    reg_write(ARD_REG_PAGE, $urandom, 4'hF, 1'b0);
    reg_write(ARD_REG_TSET_BASE + 4, $urandom, 4'hF, 1'b0);
    reg_read_check(ARD_REG_CFG);
    reg_read_check(ARD_REG_ECC_BASE);
    reg_read_check(ARD_REG_STATUS);
    seq_running = 1'b0;
    reg_write(ARD_REG_CFG, ARD_CFG_RESET, 4'hF, 1'b0);
    check_outputs();

    // Static configuration during an initialization or a frequency switch
    $display("tb_csr: static configuration guard before initialization");
    seq_init_busy = 1'b1;
    reg_write(ARD_REG_CFG, ARD_CFG_RESET, 4'hF, 1'b1);
    reg_write(ARD_REG_ECC_BASE, 32'h0123_4567, 4'hF, 1'b1);
    seq_init_busy = 1'b0;
    seq_freq_busy = 1'b1;
    reg_write(ARD_REG_CFG, ARD_CFG_RESET | (32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b1);
    seq_freq_busy = 1'b0;
    reg_read_check(ARD_REG_CFG);
    reg_read_check(ARD_REG_ECC_BASE);

    // Before initialization any field changes on a busy data path, except that ECC_EN is cleared
    traffic_idle = 1'b0;
    reg_write(ARD_REG_CFG, 32'h0001_1CE5, 4'hF, 1'b0);
    reg_write(ARD_REG_ECC_BASE, 32'h0765_4321, 4'hF, 1'b0);
    reg_write(ARD_REG_CFG, 32'h0000_1052, 4'hF, 1'b1);
    reg_write(ARD_REG_CFG, 32'h0000_1CE5, 4'hF, 1'b0);
    reg_write(ARD_REG_CFG, 32'h0001_0F52, 4'h6, 1'b0);
    reg_read_check(ARD_REG_CFG);
    check(csr_ecc_en === 1'b1, "ECC_EN kept on a busy data path");
    traffic_idle = 1'b1;

    // ECC_EN is cleared only after 8 idle cycles
    for (iter = 0; iter < 10; iter = iter + 1) ecc_clear_after_busy(iter);
    ecc_flush_busy = 1'b1;
    repeat (12) @(negedge clk);
    reg_write(ARD_REG_CFG, ARD_CFG_RESET, 4'hF, 1'b1);
    ecc_flush_busy = 1'b0;
    scrub_init_busy = 1'b1;
    repeat (12) @(negedge clk);
    reg_write(ARD_REG_CFG, ARD_CFG_RESET, 4'hF, 1'b1);
    scrub_init_busy = 1'b0;
    repeat (12) @(negedge clk);
    reg_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_ECC_FLUSH, 4'h2, 1'b0);
    reg_write(ARD_REG_CFG, ARD_CFG_RESET, 4'hF, 1'b1);
    repeat (12) @(negedge clk);
    reg_read_check(ARD_REG_CFG);
    check_outputs();

    // Status inputs
    $display("tb_csr: status");
    for (iter = 0; iter < 16; iter = iter + 1) begin
      {seq_running, seq_init_busy, seq_quiesced, txq_rq_empty} = iter[3:0];
      txq_wq_empty = iter[0] ^ iter[2];
      reg_read_check(ARD_REG_STATUS);
    end
    seq_running = 1'b0;

    // Timing set load
    $display("tb_csr: timing set load");
    for (iter = 0; iter < 6; iter = iter + 1) begin
      for (set = 0; set < ARD_NSET; set = set + 1) begin
        for (field = 0; field < 4; field = field + 1) begin
          reg_write(ARD_REG_TSET_BASE + set * ARD_REG_TSET_STRIDE + ($urandom % ARD_TIM_N) * 4,
                    $urandom, 4'hF, 1'b0);
        end
      end
      set = $urandom % ARD_NSET;
      tim_load(set);
      check_active(set);
      reg_read_check(ARD_REG_STATUS);
      data = csr_tim_act[15:0];
      reg_write(ARD_REG_TSET_BASE + set * ARD_REG_TSET_STRIDE, {16'd0, ~data[15:0]}, 4'hF, 1'b0);
      @(negedge clk);
      check(csr_tim_act[15:0] === data[15:0], "active copy held until the next load");
      tim_load(set);
      check_active(set);
    end

    // Interrupts
    $display("tb_csr: interrupts");
    reg_write(ARD_REG_INT_ENABLE, 32'd0, 4'hF, 1'b0);
    pulse_input(0);
    reg_read_check(ARD_REG_INT_STATUS);
    reg_read_check(ARD_REG_STATUS);
    check_outputs();
    check(irq === 1'b0, "irq masked");
    reg_write(ARD_REG_INT_ENABLE, 32'hFFFF_FFFF, 4'hF, 1'b0);
    reg_read_check(ARD_REG_INT_ENABLE);
    @(negedge clk);
    check(irq === 1'b1, "irq on phy fault");
    reg_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_PHY_FAULT, 4'hF, 1'b0);
    reg_read_check(ARD_REG_INT_STATUS);
    check(irq === 1'b0, "irq cleared");
    pulse_input(1);
    @(negedge clk);
    check(irq === 1'b1, "irq on init done");
    pulse_input(0);
    reg_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_INIT_DONE, 4'hF, 1'b0);
    reg_read_check(ARD_REG_INT_STATUS);
    check(irq === 1'b1, "irq held by the other source");
    reg_write(ARD_REG_INT_ENABLE, 32'd1 << ARD_INT_INIT_DONE, 4'hF, 1'b0);
    @(negedge clk);
    check(irq === 1'b0, "irq masked by enable");
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'h0, 1'b0);
    reg_read_check(ARD_REG_INT_STATUS);
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    reg_read_check(ARD_REG_INT_STATUS);
    check_outputs();

    // irq follows a write to either interrupt register one cycle after the write takes effect. Each
    // write below returns in the cycle after its access phase.
    $display("tb_csr: irq one cycle after the interrupt registers");
    reg_write(ARD_REG_INT_ENABLE, 32'd0, 4'hF, 1'b0);
    pulse_input(0);
    repeat (2) @(negedge clk);
    check(irq === 1'b0, "irq low with the source disabled");
    reg_write(ARD_REG_INT_ENABLE, 32'd1 << ARD_INT_PHY_FAULT, 4'hF, 1'b0);
    check(irq === 1'b0, "irq still low in the cycle after the INT_ENABLE write");
    @(negedge clk);
    check(irq === 1'b1, "irq high two cycles after the INT_ENABLE write");
    reg_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_PHY_FAULT, 4'hF, 1'b0);
    check(irq === 1'b1, "irq still high in the cycle after the INT_STATUS clear");
    @(negedge clk);
    check(irq === 1'b0, "irq low two cycles after the INT_STATUS clear");

    // A write that clears the enable at the edge at which the source sets its bit gives no irq
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = ARD_REG_INT_ENABLE;
    pwdata = 32'd0;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    phy_fault = 1'b1;
    check(irq === 1'b0, "irq low in the access phase");
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    phy_fault = 1'b0;
    model_write(ARD_REG_INT_ENABLE, 32'd0, 4'hF);
    model_value[ARD_REG_INT_STATUS>>2][ARD_INT_PHY_FAULT] = 1'b1;
    model_phy_fault = 1'b1;
    repeat (3) begin
      check(irq === 1'b0, "irq low after an enable cleared as the source rose");
      @(negedge clk);
    end
    reg_read_check(ARD_REG_INT_STATUS);
    reg_read_check(ARD_REG_INT_ENABLE);
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    check_outputs();

    // Control pulses, mode-register read capture
    $display("tb_csr: control and mode-register read");
    @(negedge clk);
    seq_mrr_valid = 1'b1;
    seq_mrr_data  = 8'hA5;
    @(negedge clk);
    seq_mrr_valid   = 1'b0;
    model_mrr_valid = 1'b1;
    model_mrr_data  = 8'hA5;
    reg_read_check(ARD_REG_MRR_DATA);
    pulse_input(0);
    reg_read_check(ARD_REG_STATUS);
    reg_write(ARD_REG_CTRL, 32'h0000_0037, 4'hF, 1'b0);
    reg_read_check(ARD_REG_CTRL);
    reg_read_check(ARD_REG_STATUS);
    reg_read_check(ARD_REG_MRR_DATA);
    check_outputs();
    reg_write(ARD_REG_CTRL, 32'h0000_0005, 4'hE, 1'b0);
    reg_write(ARD_REG_CTRL, 32'h0000_0004, 4'hF, 1'b0);
    reg_read_check(ARD_REG_CTRL);
    check_outputs();
    repeat (2) @(negedge clk);
    check(init_pulses == 1, "one init start pulse");
    check(freq_pulses == 2, "two frequency start pulses");

    // Sequencer table read
    $display("tb_csr: mode-register table");
    for (field = 0; field < ARD_MRW_N; field = field + 1) begin
      reg_write(ARD_REG_MRW_BASE + field * 4, $urandom, 4'hF, 1'b0);
    end
    for (field = 0; field < ARD_MRW_N; field = field + 1) begin
      seq_mrw_idx = field;
      #1;
      check(csr_mrw_entry === model_value[(ARD_REG_MRW_BASE+field*4)>>2],
            "table entry at sequencer index");
    end

    // ECC status, log, counters and interrupts
    $display("tb_csr: ECC registers and error log");
    for (iter = 0; iter < 8; iter = iter + 1) begin
      {scrub_init_busy, ecc_flush_busy} = iter[1:0];
      reg_read_check(ARD_REG_ECC_CTRL);
    end
    scrub_init_busy = 1'b0;
    ecc_flush_busy = 1'b0;
    @(negedge clk);
    scrub_init_done = 1'b1;
    @(negedge clk);
    scrub_init_done = 1'b0;
    model_init_done = 1'b1;
    reg_read_check(ARD_REG_ECC_CTRL);
    reg_write(ARD_REG_ECC_CTRL, 32'd1 << ARD_ECC_CTRL_INIT_START, 4'h1, 1'b0);
    reg_read_check(ARD_REG_ECC_CTRL);
    reg_write(ARD_REG_INT_ENABLE, 32'd0, 4'hF, 1'b0);
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    reg_write(ARD_REG_ECC_CTRL, 32'd1 << ARD_ECC_CTRL_CNT_CLEAR, 4'h1, 1'b0);
    reg_write(ARD_REG_ERR_INFO, 32'd1 << ARD_ERR_INFO_VALID, 4'h8, 1'b0);
    for (iter = 0; iter < 60; iter = iter + 1) begin
      err_event($urandom, $urandom);
      if (iter % 5 == 0) begin
        reg_read_check(ARD_REG_ERR_ADDR);
        reg_read_check(ARD_REG_ERR_INFO);
        reg_read_check(ARD_REG_ERR_CE_COUNT);
        reg_read_check(ARD_REG_ERR_UE_COUNT);
        reg_read_check(ARD_REG_INT_STATUS);
      end
      // Rearm with the wrong byte strobe first, which keeps the log
      if (iter % 7 == 3) reg_write(ARD_REG_ERR_INFO, 32'hFFFF_FFFF, 4'h7, 1'b0);
      if (iter % 7 == 6) reg_write(ARD_REG_ERR_INFO, 32'd1 << ARD_ERR_INFO_VALID, 4'h8, 1'b0);
      if (iter % 23 == 22) reg_write(ARD_REG_ECC_CTRL, 32'd1 << ARD_ECC_CTRL_CNT_CLEAR, 4'h1, 1'b0);
      if (iter % 11 == 10) reg_write(ARD_REG_INT_STATUS, 32'd1 << ARD_INT_ECC_CE, 4'hF, 1'b0);
    end
    reg_read_check(ARD_REG_ERR_ADDR);
    reg_read_check(ARD_REG_ERR_INFO);
    reg_read_check(ARD_REG_ERR_CE_COUNT);
    reg_read_check(ARD_REG_ERR_UE_COUNT);
    reg_read_check(ARD_REG_INT_STATUS);

    // A write takes effect at the end of its access phase, so a transfer that follows at once reads
    // the cleared log and counts
    $display("tb_csr: log and count clears read by the next transfer");
    err_event(2'b11, 2'b10);
    reg_read_check(ARD_REG_ERR_INFO);
    check(model_log_valid && model_log_overflow, "log valid with overflow before the clear");
    apb_write_read(ARD_REG_ERR_INFO, 32'd1 << ARD_ERR_INFO_VALID, 4'h8, ARD_REG_ERR_INFO, rdata);
    check_eq(rdata, model_read(ARD_REG_ERR_INFO), ARD_REG_ERR_INFO, "ERR_INFO right after its clear");
    check(!rdata[ARD_ERR_INFO_VALID] && !rdata[ARD_ERR_INFO_OVERFLOW], "VALID and OVERFLOW 0 in the next transfer");
    err_event(2'b01, 2'b00);
    apb_write_read(ARD_REG_ERR_INFO, 32'd1 << ARD_ERR_INFO_VALID, 4'h8, ARD_REG_ERR_INFO, rdata);
    check_eq(rdata, model_read(ARD_REG_ERR_INFO), ARD_REG_ERR_INFO, "ERR_INFO right after a clear without overflow");
    check(model_ce_count != 0 && model_ue_count != 0, "counts not zero before the clear");
    apb_write_read(ARD_REG_ECC_CTRL, 32'd1 << ARD_ECC_CTRL_CNT_CLEAR, 4'h1, ARD_REG_ERR_CE_COUNT, rdata);
    check_eq(rdata, 32'd0, ARD_REG_ERR_CE_COUNT, "ERR_CE_COUNT right after CNT_CLEAR");
    err_event(2'b10, 2'b10);
    apb_write_read(ARD_REG_ECC_CTRL, 32'd1 << ARD_ECC_CTRL_CNT_CLEAR, 4'h1, ARD_REG_ERR_UE_COUNT, rdata);
    check_eq(rdata, 32'd0, ARD_REG_ERR_UE_COUNT, "ERR_UE_COUNT right after CNT_CLEAR");
    apb_write_read(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, ARD_REG_INT_STATUS, rdata);
    check_eq(rdata, model_read(ARD_REG_INT_STATUS), ARD_REG_INT_STATUS, "INT_STATUS right after its clear");
    reg_read_check(ARD_REG_ERR_ADDR);
    reg_read_check(ARD_REG_ERR_INFO);
    reg_read_check(ARD_REG_ERR_CE_COUNT);
    reg_read_check(ARD_REG_ERR_UE_COUNT);
    reg_write(ARD_REG_INT_ENABLE, 32'd1 << ARD_INT_ECC_UE, 4'hF, 1'b0);
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    err_event(2'b01, 2'b00);
    check_outputs();
    check(irq === 1'b0, "corrected error masked");
    err_event(2'b10, 2'b10);
    check_outputs();
    check(irq === 1'b1, "uncorrectable error raises irq");
    reg_write(ARD_REG_INT_STATUS, 32'hFFFF_FFFF, 4'hF, 1'b0);
    reg_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_ECC_FLUSH, 4'h2, 1'b0);
    reg_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_ECC_FLUSH, 4'h1, 1'b0);
    repeat (2) @(negedge clk);
    check(flush_pulses == model_flush_pulses, "one flush pulse per CTRL.ECC_FLUSH write");
    check(scrub_init_pulses == model_init_pulses, "one init pulse per ECC_CTRL.INIT_START write");
    check(model_flush_pulses > 0 && model_init_pulses > 0, "flush and init pulses exercised");
    check_outputs();

    // Counters
    $display("tb_csr: counters");
    reg_write(ARD_REG_QOS_BASE + 0 * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, 32'h2, 4'hF, 1'b0);
    reg_write(ARD_REG_QOS_BASE + 3 * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, 32'h2, 4'hF, 1'b0);
    reg_write(ARD_REG_QOS_BASE + 5 * ARD_REG_QOS_STRIDE + ARD_QOS_CFG, 32'h1, 4'hF, 1'b0);
    reg_write(ARD_REG_CNT_RT_BOUND_BASE + 0 * 4, 32'd300, 4'hF, 1'b0);
    reg_write(ARD_REG_CNT_RT_BOUND_BASE + 3 * 4, 32'd150, 4'h1, 1'b0);
    reg_write(ARD_REG_CNT_CTRL, 32'h3, 4'hF, 1'b0);
    repeat (3) @(negedge clk);
    model_counters(0, 0);
    count_known = 1'b1;
    check_counters();
    reg_read_check(ARD_REG_CNT_CTRL);
    for (iter = 0; iter < 3; iter = iter + 1) begin
      reg_write(ARD_REG_CNT_CTRL, 32'h3, 4'hF, 1'b0);
      reg_write(ARD_REG_CNT_CTRL, 32'h0, 4'hF, 1'b0);
      unfreeze_cycle = apb_access_cycle;
      seq_running = 1'b1;
      ev_drive = 1'b1;
      repeat (2000 + ($urandom % 1000)) @(negedge clk);
      // Freeze in mid-traffic the last time round, after a quiet gap the others
      if (iter != 2) begin
        ev_drive = 1'b0;
        repeat (3) @(negedge clk);
      end
      reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
      freeze_cycle = apb_access_cycle;
      ev_drive = 1'b0;
      repeat (5) @(negedge clk);
      model_counters(unfreeze_cycle, freeze_cycle);
      check_counters();
      reg_read_check(ARD_REG_CNT_TOTAL_HI);
      reg_read_check(ARD_REG_CNT_CTRL);
      check_category_sum($sformatf("window %0d", iter));
    end
    txq_rq_empty = 1'b1;
    txq_wq_empty = 1'b1;
    seq_running = 1'b0;
    reg_write(ARD_REG_CNT_CTRL, 32'h0, 4'hF, 1'b0);
    count_known = 1'b0;
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_LO, 0, 0, rdata, err);
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_HI, 0, 0, hi_word, err);
    check(rdata > model_value[ARD_REG_CNT_TOTAL_LO>>2] && hi_word == 0,
          "total counts on when unfrozen");
    reg_write(ARD_REG_CNT_CTRL, 32'h1, 4'hF, 1'b0);
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_LO, 0, 0, rdata, err);
    check(rdata < 8, "total cleared");
    apb_xfer(1'b0, ARD_REG_CNT_RD_DATA, 0, 0, rdata, err);
    check(rdata == 0, "read data counter cleared");
    apb_xfer(1'b0, ARD_REG_CNT_RT_LATE_BASE, 0, 0, rdata, err);
    check(rdata == 0, "late count cleared");
    apb_xfer(1'b0, ARD_REG_CNT_RT_BOUND_BASE, 0, 0, rdata, err);
    check(rdata == 300, "bound kept by a clear");

    // A category counter wraps to zero and the categories still add up, modulo 2^32
    $display("tb_csr: category counter wrap");
    reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
    @(negedge clk);
    begin
      reg [31:0] offset;
      offset = 32'hFFFF_FFD7 - u_dut.u_cnt.cnt_cat_q[2];
      u_dut.u_cnt.cnt_cat_q[2] = u_dut.u_cnt.cnt_cat_q[2] + offset;
      u_dut.u_cnt.cnt_total_lo_q = u_dut.u_cnt.cnt_total_lo_q + offset;
    end
    reg_write(ARD_REG_CNT_CTRL, 32'h0, 4'hF, 1'b0);
    repeat (100) @(negedge clk);
    reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
    apb_xfer(1'b0, ARD_REG_CNT_IDLE_REF, 0, 0, rdata, err);
    check(rdata < 32'd100, "refresh category wrapped through zero");
    check_category_sum("after wrap");
    reg_write(ARD_REG_CNT_CTRL, 32'h3, 4'hF, 1'b0);

    // CNT_ECC_CE and CNT_ECC_UE count failing 64-bit words: an upper-word error counts one and an
    // error in both words of a beat two
    $display("tb_csr: ECC word counts");
    reg_write(ARD_REG_CNT_CTRL, 32'h3, 4'hF, 1'b0);
    reg_write(ARD_REG_CNT_CTRL, 32'h0, 4'hF, 1'b0);
    @(posedge clk);
    ecc_ce_force = 2'b10;
    @(posedge clk);
    ecc_ce_force = 2'b11;
    @(posedge clk);
    ecc_ce_force = 2'b00;
    ecc_ue_force = 2'b10;
    @(posedge clk);
    ecc_ue_force = 2'b11;
    @(posedge clk);
    ecc_ue_force = 2'b00;
    repeat (6) @(negedge clk);
    reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
    apb_xfer(1'b0, ARD_REG_CNT_ECC_CE, 0, 0, rdata, err);
    check_eq(rdata, 32'd3, ARD_REG_CNT_ECC_CE, "corrected words of two beats");
    apb_xfer(1'b0, ARD_REG_CNT_ECC_UE, 0, 0, rdata, err);
    check_eq(rdata, 32'd3, ARD_REG_CNT_ECC_UE, "uncorrectable words of two beats");

    // Carry into the upper word, from a lower word preset while frozen
    $display("tb_csr: total counter carry");
    reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
    @(negedge clk);
    u_dut.u_cnt.cnt_total_lo_q = 32'hFFFF_FF00;
    reg_write(ARD_REG_CNT_CTRL, 32'h0, 4'hF, 1'b0);
    unfreeze_cycle = apb_access_cycle;
    repeat (300) @(negedge clk);
    reg_write(ARD_REG_CNT_CTRL, 32'h2, 4'hF, 1'b0);
    freeze_cycle = apb_access_cycle;
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_LO, 0, 0, rdata, err);
    apb_xfer(1'b0, ARD_REG_CNT_TOTAL_HI, 0, 0, hi_word, err);
    check({hi_word, rdata} == 64'h0000_0000_FFFF_FF00 + (freeze_cycle - unfreeze_cycle),
          "64-bit total across the carry");
    $display("tb_csr: total reads 0x%08h_%08h after %0d cycles", hi_word, rdata,
             freeze_cycle - unfreeze_cycle);

    // After an initialization: stopped only in a quiesce, and only ECC_EN may be cleared
    $display("tb_csr: static configuration guard after initialization");
    {seq_running, seq_init_busy, seq_freq_busy} = 3'b000;
    data = model_value[ARD_REG_CFG>>2];
    check(data[ARD_CFG_ECC_EN] === 1'b1, "ECC_EN set before the guard checks");
    reg_write(ARD_REG_CFG, data, 4'hF, 1'b1);
    reg_write(ARD_REG_CTRL, 32'd1 << ARD_CTRL_QUIESCE, 4'h1, 1'b0);
    reg_write(ARD_REG_CFG, data, 4'hF, 1'b0);
    reg_write(ARD_REG_CFG, data ^ (32'd1 << ARD_CFG_BL32), 4'hF, 1'b1);
    reg_write(ARD_REG_CFG, data ^ (32'd1 << ARD_CFG_TWO_RANKS), 4'h1, 1'b1);
    reg_write(ARD_REG_CFG, data ^ (32'd1 << ARD_CFG_ROW_BITS_LSB), 4'h2, 1'b1);
    reg_write(ARD_REG_CFG, data ^ (32'd1 << ARD_CFG_REF_PER_BANK), 4'h4, 1'b1);
    reg_write(ARD_REG_CFG, data ^ (32'd1 << ARD_CFG_REF_PER_BANK), 4'h3, 1'b0);
    reg_write(ARD_REG_CFG, data ^ (32'd3 << ARD_CFG_MAP_LSB) ^ (32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b1);
    word = model_value[ARD_REG_ECC_BASE>>2];
    reg_write(ARD_REG_ECC_BASE, word ^ 32'h0000_0100, 4'hF, 1'b1);
    reg_write(ARD_REG_ECC_BASE, word ^ 32'h0000_0100, 4'hC, 1'b0);
    reg_write(ARD_REG_ECC_BASE, word | 32'hF800_0000, 4'hF, 1'b0);
    traffic_idle = 1'b0;
    reg_write(ARD_REG_CFG, data & ~(32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b1);
    traffic_idle = 1'b1;
    repeat (12) @(negedge clk);
    seq_running = 1'b1;
    reg_write(ARD_REG_CFG, data & ~(32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b1);
    seq_running = 1'b0;
    reg_write(ARD_REG_CFG, data & ~(32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b0);
    check(csr_ecc_en === 1'b0, "ECC_EN cleared in a quiesce");
    reg_write(ARD_REG_CFG, data, 4'hF, 1'b1);
    reg_read_check(ARD_REG_CFG);
    reg_read_check(ARD_REG_ECC_BASE);
    reg_write(ARD_REG_CTRL, 32'd0, 4'h1, 1'b0);
    reg_write(ARD_REG_CFG, data & ~(32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b1);
    check_outputs();

    // Reset in the middle of traffic
    $display("tb_csr: reset");
    reg_write(ARD_REG_PAGE, 32'h1234_0002, 4'hF, 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    #2;
    check(pready === 1'b0 && csr_page_policy === 2'd0, "asynchronous reset");
    model_reset();
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    reg_write(ARD_REG_CFG, ARD_CFG_RESET | (32'd1 << ARD_CFG_ECC_EN), 4'hF, 1'b0);
    reg_read_check(ARD_REG_PAGE);
    reg_read_check(ARD_REG_CFG);
    check_outputs();
    check_active(0);

    $display("%0d passed, %0d failed", pass_count, fail_count);
    if (fail_count != 0) $fatal(1, "tb_csr failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 30000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_csr: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_csr: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_csr: %0d cycles", wd_cycles);

endmodule
