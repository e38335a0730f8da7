// AXI read port: AR intake and split into read accesses

module ard_axi_rsplit (
    input         clk,
    input         rst_n,
    input         seq_running,
    input  [33:0] map_data_limit,
    input         csr_bl32,
    input         s_arvalid,
    output        s_arready,
    input  [ 7:0] s_arid,
    input  [32:0] s_araddr,
    input  [ 7:0] s_arlen,
    input  [ 2:0] s_arsize,
    input  [ 1:0] s_arburst,
    input  [15:0] lat_now,
    output        axi_rd_valid,
    input         qos_rd_ready,
    output [32:0] axi_rd_addr,
    output [ 6:0] axi_rd_rbl,
    output        rs_alloc_req,
    input         rs_alloc_valid,
    input  [ 6:0] rs_alloc_line,
    output        rs_info_push,
    output [61:0] rs_info_data,
    input         rs_info_full,
    output        rs_line_push,
    output [ 6:0] rs_line_data,
    output        rs_line_last,
    input         rs_line_full,
    output        axi_rd_waste_valid,
    output [ 6:0] axi_rd_waste
);

  // Only part of the shared set is used here
  /* verilator lint_off UNUSEDPARAM */
  `include "ard_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam AR_W = 95;
  localparam RQ_W = 40;

  // Shift the burst length on the way into the AR FIFO, so that the check at the FIFO head
  // starts from the add
  wire [11:0] push_low_mask;
  wire [12:0] push_len;

  ard_axi_span u_ar_span (
      .burst_len    (s_arlen),
      .burst_size   (s_arsize),
      .span_low_mask(push_low_mask),
      .span_len     (push_len)
  );

  // AR FIFO
  wire            ar_valid;
  wire [AR_W-1:0] ar_head;
  wire            ar_full;
  wire            ar_pop;

  ard_axi_fifo #(
      .WIDTH(AR_W),
      .DEPTH(4),
      .CNT_W(3)
  ) u_ar_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (s_arvalid && s_arready),
      .push_data ({push_len, push_low_mask, lat_now, s_arid, s_araddr, s_arlen, s_arsize, s_arburst}),
      .pop       (ar_pop),
      .head_valid(ar_valid),
      .head_data (ar_head),
      .full      (ar_full)
  );

  assign s_arready = rst_n && !ar_full;

  wire [15:0] ar_stamp = ar_head[69:54];
  wire [7:0] ar_id = ar_head[53:46];
  wire [32:0] ar_addr = ar_head[45:13];
  wire [7:0] ar_len = ar_head[12:5];
  wire [2:0] ar_size = ar_head[4:2];
  wire [1:0] ar_burst = ar_head[1:0];
  wire [12:0] ar_len_bytes = ar_head[94:82];
  wire [11:0] ar_low_mask = ar_head[81:70];

  // Check the burst at the FIFO head
  wire [1:0] ar_resp;
  wire ar_wrap;

  // An INCR split ends at its last access, a wrap after a fixed count that is one more when it
  // starts inside an access
  wire [11:0] ar_wmask;
  // Only the access bits of the last byte are needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [12:0] ar_last_lo;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [11:0] ar_last_acc = csr_bl32 ? {ar_last_lo[11:6], 6'd0} : {ar_last_lo[11:5], 5'd0};
  wire ar_wrap_inside = csr_bl32 ? (ar_addr[5:0] != 6'd0) : (ar_addr[4:0] != 5'd0);
  wire [3:0] ar_wrap_accs = csr_bl32 ? {1'b0, ar_wmask[8:6]} : ar_wmask[8:5];
  wire [4:0] ar_wrap_left = (ar_wrap_accs == 4'd0) ? 5'd0 :
      {1'b0, ar_wrap_accs} + {4'd0, ar_wrap_inside};

  ard_axi_burst_chk u_ar_chk (
      .burst_addr    (ar_addr),
      .burst_len     (ar_len),
      .burst_size    (ar_size),
      .burst_type    (ar_burst),
      .map_data_limit(map_data_limit),
      .span_low_mask (ar_low_mask),
      .span_len      (ar_len_bytes),
      .burst_resp    (ar_resp),
      .burst_wrap    (ar_wrap),
      .burst_wmask   (ar_wmask),
      .burst_last_lo (ar_last_lo)
  );

  // Spare lines
  wire       spare_valid;
  wire [6:0] spare_line;
  wire       spare_full;
  wire       spare_pop;

  ard_axi_fifo #(
      .WIDTH(7),
      .DEPTH(2),
      .CNT_W(2)
  ) u_spare_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rs_alloc_valid),
      .push_data (rs_alloc_line),
      .pop       (spare_pop),
      .head_valid(spare_valid),
      .head_data (spare_line),
      .full      (spare_full)
  );

  assign rs_alloc_req = seq_running && !spare_full;

  // Access requests toward the arbiter
  wire rq_valid;
  wire [RQ_W-1:0] rq_head;
  wire rq_full;
  wire rq_push;

  // Split state
  reg sp_active_q;
  reg [20:0] sp_hi_q;
  reg [11:0] sp_acc_q;
  reg [4:0] sp_left_q;
  reg [11:0] sp_last_q;
  reg sp_wrap_q;
  reg [11:0] sp_wmask_q;
  reg sp_final_q;

  wire [11:0] sp_acc_bytes = csr_bl32 ? 12'd64 : 12'd32;
  wire [11:0] sp_acc_sum = sp_acc_q + sp_acc_bytes;
  wire [    11:0] sp_acc_next = sp_wrap_q ? ((sp_acc_q & ~sp_wmask_q) | (sp_acc_sum & sp_wmask_q)) :
      sp_acc_sum;
  wire sp_emit = sp_active_q && seq_running && spare_valid && !rq_full && !rs_line_full;
  wire sp_done = sp_emit && sp_final_q;

  // Decide a cycle ahead whether the next access ends the split, which keeps the compares off the
  // AR FIFO pop
  wire [11:0] ar_first_acc = csr_bl32 ? {ar_addr[11:6], 6'd0} : {ar_addr[11:5], 5'd0};
  wire ar_final = ar_wrap ? (ar_wrap_left == 5'd0) : (ar_first_acc == ar_last_acc);
  wire [4:0] sp_left_next = sp_left_q - 5'd1;
  wire sp_final_next = sp_wrap_q ? (sp_left_next == 5'd0) : (sp_acc_next == sp_last_q);

  ard_axi_fifo #(
      .WIDTH(RQ_W),
      .DEPTH(2),
      .CNT_W(2)
  ) u_rq_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rq_push),
      .push_data ({sp_hi_q, sp_acc_q, spare_line}),
      .pop       (qos_rd_ready),
      .head_valid(rq_valid),
      .head_data (rq_head),
      .full      (rq_full)
  );

  assign axi_rd_valid = rq_valid;
  assign axi_rd_addr  = rq_head[39:7];
  assign axi_rd_rbl   = rq_head[6:0];

  assign rq_push      = sp_emit;
  assign spare_pop    = sp_emit;
  assign rs_line_push = sp_emit;
  assign rs_line_data = spare_line;
  assign rs_line_last = sp_done;

  // Take the next burst, also in the cycle the previous split ends
  assign ar_pop       = ar_valid && seq_running && !rs_info_full && (!sp_active_q || sp_done);
  assign rs_info_push = ar_pop;
  assign rs_info_data = {ar_stamp, ar_id, ar_len, ar_size, ar_wrap, ar_addr[11:0], ar_wmask, ar_resp};

  // Bytes of the burst's accesses that no R beat carries: the head of the first access and the
  // tail of the last one for INCR, the rest of the access for a wrap smaller than an access
  wire [5:0] waste_head = csr_bl32 ? ar_addr[5:0] : {1'b0, ar_addr[4:0]};
  wire [5:0] waste_tail = csr_bl32 ? ~ar_last_lo[5:0] : {1'b0, ~ar_last_lo[4:0]};
  wire [6:0] waste_wrap_bytes = {1'b0, ar_wmask[5:0]} + 7'd1;
  wire waste_wrap_small = csr_bl32 ? (ar_wmask[11:6] == 6'd0) && (ar_wmask[5:0] != 6'h3f) :
      (ar_wmask[11:5] == 7'd0) && (ar_wmask[4:0] != 5'h1f);
  wire [6:0] waste_acc_bytes = csr_bl32 ? 7'd64 : 7'd32;
  wire [6:0] waste_bytes = !ar_wrap ? ({1'b0, waste_head} + {1'b0, waste_tail}) :
      (waste_wrap_small ? waste_acc_bytes - waste_wrap_bytes : 7'd0);
  reg        waste_valid_q;
  reg  [6:0] waste_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waste_valid_q <= 1'b0;
    end else begin
      waste_valid_q <= ar_pop && (ar_resp == ARD_RESP_OKAY);
    end
  end

  always @(posedge clk) begin
    if (ar_pop) begin
      waste_q <= waste_bytes;
    end
  end

  assign axi_rd_waste_valid = waste_valid_q;
  assign axi_rd_waste = waste_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sp_active_q <= 1'b0;
    end else if (ar_pop) begin
      sp_active_q <= (ar_resp == ARD_RESP_OKAY);
    end else if (sp_done) begin
      sp_active_q <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (ar_pop) begin
      sp_hi_q    <= ar_addr[32:12];
      sp_acc_q   <= ar_first_acc;
      sp_left_q  <= ar_wrap_left;
      sp_last_q  <= ar_last_acc;
      sp_wrap_q  <= ar_wrap;
      sp_wmask_q <= ar_wmask;
      sp_final_q <= ar_final;
    end else if (sp_emit) begin
      sp_acc_q   <= sp_acc_next;
      sp_left_q  <= sp_left_next;
      sp_final_q <= sp_final_next;
    end
  end

endmodule
