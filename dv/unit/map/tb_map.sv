// Address map unit test

module tb_map;

  localparam int NPORT = 8;
  localparam int AW = 33;
  localparam int KIND_NONE = 0;
  localparam int KIND_PAGE = 1;
  localparam int KIND_BANK = 2;
  localparam int KIND_ROW = 3;
  localparam int KIND_RANK = 4;

  logic                clk;
  logic                rst_n;
  logic [         1:0] csr_bank_org;
  logic                csr_two_ranks;
  logic [         1:0] csr_map;
  logic                csr_bl32;
  logic [         4:0] csr_row_bits;
  logic                csr_ecc_en;
  logic [NPORT*AW-1:0] axi_rd_addr;
  logic [NPORT*AW-1:0] axi_wr_addr;
  logic [   NPORT-1:0] map_rd_rank;
  logic [ NPORT*4-1:0] map_rd_bank;
  logic [NPORT*18-1:0] map_rd_row;
  logic [ NPORT*6-1:0] map_rd_col;
  logic [   NPORT-1:0] map_wr_rank;
  logic [ NPORT*4-1:0] map_wr_bank;
  logic [NPORT*18-1:0] map_wr_row;
  logic [ NPORT*6-1:0] map_wr_col;
  logic [        33:0] map_data_limit;
  logic [        33:0] int_addr;
  logic                int_rank;
  logic [         3:0] int_bank;
  logic [        17:0] int_row;
  logic [         5:0] int_col;
  logic [        27:0] ird_laddr_in;
  logic [        27:0] iwr_laddr_in;
  logic                ird_rank;
  logic [         3:0] ird_bank;
  logic [        17:0] ird_row;
  logic [         5:0] ird_col;
  logic                int_wr_rank;
  logic [         3:0] int_wr_bank;
  logic [        17:0] int_wr_row;
  logic [         5:0] int_wr_col;
  logic                int_eline;
  logic [        27:0] int_laddr;
  logic [        27:0] int_wr_laddr;

  int                  n_pass = 0;
  int                  n_fail = 0;
  int                  seed = 1;

  // Decode layout of the current configuration
  int                  lay_kind       [34];
  int                  lay_idx        [34];
  int                  cap_exp;
  int                  bank_bits;
  int                  offset_bits;

  ard_map dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .csr_bank_org  (csr_bank_org),
      .csr_two_ranks (csr_two_ranks),
      .csr_map       (csr_map),
      .csr_bl32      (csr_bl32),
      .csr_row_bits  (csr_row_bits),
      .csr_ecc_en    (csr_ecc_en),
      .axi_rd_addr   (axi_rd_addr),
      .axi_wr_addr   (axi_wr_addr),
      .ecc_ird_laddr (ird_laddr_in),
      .ecc_ird_eline (int_eline),
      .ecc_iwr_laddr (iwr_laddr_in),
      .ecc_iwr_eline (!int_eline),
      .map_rd_rank   (map_rd_rank),
      .map_rd_bank   (map_rd_bank),
      .map_rd_row    (map_rd_row),
      .map_rd_col    (map_rd_col),
      .map_wr_rank   (map_wr_rank),
      .map_wr_bank   (map_wr_bank),
      .map_wr_row    (map_wr_row),
      .map_wr_col    (map_wr_col),
      .map_ird_laddr (int_laddr),
      .map_ird_rank  (ird_rank),
      .map_ird_bank  (ird_bank),
      .map_ird_row   (ird_row),
      .map_ird_col   (ird_col),
      .map_iwr_laddr (int_wr_laddr),
      .map_iwr_rank  (int_wr_rank),
      .map_iwr_bank  (int_wr_bank),
      .map_iwr_row   (int_wr_row),
      .map_iwr_col   (int_wr_col),
      .map_data_limit(map_data_limit)
  );

  // Reference decoder over the full 34-bit space
  ard_map_decode u_int_decode (
      .csr_bank_org (csr_bank_org),
      .csr_two_ranks(csr_two_ranks),
      .csr_map      (csr_map),
      .csr_bl32     (csr_bl32),
      .csr_row_bits (csr_row_bits),
      .dec_addr     (int_addr[33:5]),
      .dec_rank     (int_rank),
      .dec_bank     (int_bank),
      .dec_row      (int_row),
      .dec_col      (int_col)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      n_pass++;
    end else begin
      n_fail++;
      if (n_fail <= 20) begin
        $error("FAIL %s (org %0d ranks %0d map %0d bl32 %0d rows %0d)", what, csr_bank_org,
               csr_two_ranks, csr_map, csr_bl32, csr_row_bits);
      end
    end
  endtask

  // Lay out the address bits from the bottom up
  task automatic build_layout();
    int pos;
    int page_low;
    bank_bits = (csr_bank_org == 2'd0) ? 3 : 4;
    offset_bits = csr_bl32 ? 6 : 5;
    cap_exp = 11 + bank_bits + int'(csr_row_bits) + (csr_two_ranks ? 1 : 0);
    for (int i = 0; i < 34; i++) begin
      lay_kind[i] = KIND_NONE;
      lay_idx[i]  = 0;
    end
    pos = 0;
    page_low = (csr_map == 2'd0) ? 11 : offset_bits;
    for (int i = 0; i < page_low; i++) begin
      lay_kind[pos] = KIND_PAGE;
      lay_idx[pos]  = i;
      pos++;
    end
    for (int i = 0; i < bank_bits; i++) begin
      lay_kind[pos] = KIND_BANK;
      lay_idx[pos]  = i;
      pos++;
    end
    for (int i = page_low; i < 11; i++) begin
      lay_kind[pos] = KIND_PAGE;
      lay_idx[pos]  = i;
      pos++;
    end
    for (int i = 0; i < int'(csr_row_bits); i++) begin
      lay_kind[pos] = KIND_ROW;
      lay_idx[pos]  = i;
      pos++;
    end
    if (csr_two_ranks && pos < 34) begin
      lay_kind[pos] = KIND_RANK;
      lay_idx[pos]  = 0;
      pos++;
    end
  endtask

  // Reference decode: gather the fields, then undo the hash
  function automatic logic [28:0] ref_decode(input logic [33:0] addr);
    logic [10:0] page;
    logic [3:0] bank;
    logic [17:0] row;
    logic rank;
    page = '0;
    bank = '0;
    row  = '0;
    rank = 1'b0;
    for (int i = 0; i < 34; i++) begin
      case (lay_kind[i])
        KIND_PAGE: page[lay_idx[i]] = addr[i];
        KIND_BANK: bank[lay_idx[i]] = addr[i];
        KIND_ROW:  row[lay_idx[i]] = addr[i];
        KIND_RANK: rank = addr[i];
        default:   ;
      endcase
    end
    if (csr_map == 2'd2) begin
      for (int b = 0; b < bank_bits; b++) bank[b] ^= row[b];
      if (csr_two_ranks) rank ^= row[bank_bits];
    end
    if (csr_bl32) page[5] = 1'b0;
    return {rank, bank, row, page[10:5]};
  endfunction

  // Reference encode: hash the fields, then scatter them
  function automatic logic [33:0] ref_encode(input logic [28:0] fields, input logic [4:0] low);
    logic [10:0] page;
    logic [3:0] bank;
    logic [17:0] row;
    logic rank;
    logic [33:0] addr;
    {rank, bank, row, page[10:5]} = fields;
    page[4:0] = low;
    if (csr_map == 2'd2) begin
      for (int b = 0; b < bank_bits; b++) bank[b] ^= row[b];
      if (csr_two_ranks) rank ^= row[bank_bits];
    end
    addr = '0;
    for (int i = 0; i < 34; i++) begin
      case (lay_kind[i])
        KIND_PAGE: addr[i] = page[lay_idx[i]];
        KIND_BANK: addr[i] = bank[lay_idx[i]];
        KIND_ROW:  addr[i] = row[lay_idx[i]];
        KIND_RANK: addr[i] = rank;
        default:   ;
      endcase
    end
    return addr;
  endfunction

  function automatic logic [28:0] port_fields(input bit wr, input int port);
    if (wr) begin
      return {
        map_wr_rank[port], map_wr_bank[port*4+:4], map_wr_row[port*18+:18], map_wr_col[port*6+:6]
      };
    end
    return {
      map_rd_rank[port], map_rd_bank[port*4+:4], map_rd_row[port*18+:18], map_rd_col[port*6+:6]
    };
  endfunction

  function automatic logic [33:0] rand_addr(input int limit_exp);
    logic [63:0] value;
    value = {$urandom(), $urandom()};
    if (limit_exp < 64) value = value & ((64'd1 << limit_exp) - 1);
    return value[33:0];
  endfunction

  // Check range rules of one decoded field set
  task automatic check_ranges(input logic [28:0] fields, input string where);
    logic rank;
    logic [3:0] bank;
    logic [17:0] row;
    logic [5:0] col;
    {rank, bank, row, col} = fields;
    check(!(bank_bits == 3 && bank[3]), {where, " bank above 8B range"});
    check((row >> csr_row_bits) == 0, {where, " row above programmed width"});
    check(csr_two_ranks || !rank, {where, " rank 1 with one rank"});
    check(!(csr_bl32 && col[0]), {where, " odd column with BL32"});
  endtask

  // Compare every port decoder with the reference
  task automatic run_ports(input int rounds);
    logic [33:0] addr[2*NPORT];
    logic [33:0] limit_addr;
    int span;
    span = (cap_exp < AW) ? cap_exp : AW;
    for (int r = 0; r < rounds; r++) begin
      for (int k = 0; k < 2 * NPORT; k++) begin
        addr[k] = rand_addr(span);
        if (k == 0 && r == 0) addr[k] = 0;
        if (k == 1 && r == 0) addr[k] = (34'd1 << span) - 1;
        if (k < NPORT) axi_rd_addr[k*AW+:AW] = addr[k][32:0];
        else axi_wr_addr[(k-NPORT)*AW+:AW] = addr[k][32:0];
      end
      #1;
      for (int k = 0; k < 2 * NPORT; k++) begin
        logic [28:0] got;
        logic [33:0] aligned;
        got = port_fields(k >= NPORT, k % NPORT);
        aligned = addr[k] & ~((34'd1 << offset_bits) - 1);
        check(got == ref_decode(aligned), "port decode against reference");
        check(ref_encode(got, aligned[4:0]) == aligned, "encode of decode returns the address");
        check_ranges(got, "port");
      end
    end
  endtask

  // Prove the decode a bijection: it is linear, and the images of the
  // address bits inside the capacity are independent
  task automatic run_bijection();
    logic [28:0] basis[34];
    logic [28:0] image;
    logic [28:0] pivots[29];
    bit have_pivot[29];
    int independent;
    int needed;
    for (int k = 0; k < 34; k++) begin
      int_addr = 34'd1 << k;
      #1;
      basis[k] = {int_rank, int_bank, int_row, int_col};
      if (k < offset_bits) check(basis[k] == 0, "offset bit selects nothing");
      if (k >= cap_exp) check(basis[k] == 0, "bit above capacity selects nothing");
      check(basis[k] == ref_decode(34'd1 << k), "single-bit decode against reference");
    end
    // Check linearity on random pairs
    for (int r = 0; r < 32; r++) begin
      logic [33:0] a;
      logic [28:0] expect_img;
      a = rand_addr(34) & ~((34'd1 << offset_bits) - 1);
      expect_img = '0;
      for (int k = 0; k < 34; k++) if (a[k]) expect_img ^= basis[k];
      int_addr = a;
      #1;
      check({int_rank, int_bank, int_row, int_col} == expect_img, "decode is linear");
    end
    // Eliminate over GF(2)
    for (int p = 0; p < 29; p++) have_pivot[p] = 0;
    independent = 0;
    needed = cap_exp - offset_bits;
    for (int k = offset_bits; k < cap_exp; k++) begin
      image = basis[k];
      for (int p = 28; p >= 0; p--) begin
        if (image[p]) begin
          if (have_pivot[p]) begin
            image ^= pivots[p];
          end else begin
            pivots[p] = image;
            have_pivot[p] = 1;
            independent++;
            break;
          end
        end
      end
    end
    check(independent == needed, "address bits map to independent fields");
  endtask

  // Enumerate a window of accesses and look for a repeated location
  task automatic run_window(input int lines);
    bit seen[logic [28:0]];
    logic [33:0] base;
    int repeats;
    repeats = 0;
    base = rand_addr(cap_exp) & ~((34'd1 << (offset_bits + $clog2(lines))) - 1);
    for (int i = 0; i < lines; i++) begin
      int_addr = base + (34'(i) << offset_bits);
      #1;
      if (seen.exists({int_rank, int_bank, int_row, int_col})) repeats++;
      seen[{int_rank, int_bank, int_row, int_col}] = 1;
    end
    check(repeats == 0, "window decodes to distinct locations");
  endtask

  // Check the data limit and the ECC line address
  task automatic run_limit_and_ecc();
    longint unsigned cap;
    longint unsigned expect_limit;
    longint unsigned ecc_base;
    longint unsigned access;
    cap = 64'd1 << cap_exp;
    access = csr_bl32 ? 64 : 32;
    expect_limit = csr_ecc_en ? (cap / 8) * 7 : cap;
    if (expect_limit > 64'h3_ffff_ffff) expect_limit = 64'h3_ffff_ffff;
    @(posedge clk);
    #1;
    check(64'(map_data_limit) == expect_limit, "data limit");
    ecc_base = cap - cap / 8;
    for (int r = 0; r < 64; r++) begin
      longint unsigned data;
      longint unsigned expect_line;
      longint unsigned top;
      top = ecc_base;
      if (top > 64'h1_ffff_ffff) top = 64'h2_0000_0000;
      data = {$urandom(), $urandom()} % top;
      if (r == 0) data = 0;
      if (r == 1) data = top - 1;
      // Read port takes the ECC line, write port the data line, then the other way round
      for (int side = 0; side < 2; side++) begin
        logic [33:0] eline_bytes;
        logic [28:0] got_e;
        logic [28:0] got_d;
        int_eline = (side == 0);
        ird_laddr_in = data[32:5];
        iwr_laddr_in = data[32:5];
        #1;
        expect_line = (ecc_base + data / 8) / access * access;
        eline_bytes = expect_line[33:0];
        if (side == 0) begin
          got_e = {ird_rank, ird_bank, ird_row, ird_col};
          got_d = {int_wr_rank, int_wr_bank, int_wr_row, int_wr_col};
          check(int_laddr == eline_bytes[32:5], "ECC line address, read port");
          check(int_wr_laddr == data[32:5], "data line address, write port");
        end else begin
          got_e = {int_wr_rank, int_wr_bank, int_wr_row, int_wr_col};
          got_d = {ird_rank, ird_bank, ird_row, ird_col};
          check(int_wr_laddr == eline_bytes[32:5], "ECC line address, write port");
          check(int_laddr == data[32:5], "data line address, read port");
        end
        check(expect_line >= ecc_base && expect_line + access <= cap, "ECC line inside the check region");
        check(got_e == ref_decode(eline_bytes), "ECC line decode through the internal port");
        check(got_d == ref_decode({1'b0, data[32:0]} & ~34'(access - 1)),
              "data line decode through the internal port");
        check_ranges(got_e, "ECC line");
      end
    end
  endtask

  initial begin
    int configs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("tb_map: seed %0d", seed);
    rst_n = 1'b0;
    csr_bank_org = 2'd0;
    csr_two_ranks = 1'b0;
    csr_map = 2'd0;
    csr_bl32 = 1'b1;
    csr_row_bits = 5'd16;
    csr_ecc_en = 1'b0;
    axi_rd_addr = '0;
    axi_wr_addr = '0;
    int_addr = '0;
    int_eline = 1'b0;
    ird_laddr_in = '0;
    iwr_laddr_in = '0;
    repeat (3) @(posedge clk);
    #1;
    check(map_data_limit == 0, "data limit cleared in reset");
    rst_n   = 1'b1;
    configs = 0;
    for (int org = 0; org < 3; org++) begin
      for (int map = 0; map < 3; map++) begin
        for (int bl = 0; bl < 2; bl++) begin
          for (int ranks = 0; ranks < 2; ranks++) begin
            for (int rows = 14; rows <= 18; rows++) begin
              csr_bank_org = 2'(org);
              csr_map = 2'(map);
              csr_bl32 = bl[0];
              csr_two_ranks = ranks[0];
              csr_row_bits = 5'(rows);
              csr_ecc_en = 1'($urandom_range(0, 1));
              build_layout();
              run_ports(8);
              run_bijection();
              run_limit_and_ecc();
              csr_ecc_en = !csr_ecc_en;
              run_limit_and_ecc();
              if (rows == 14) run_window(4096);
              configs++;
            end
          end
        end
        $display("tb_map: org %0d map %0d done, %0d configurations, %0d checks failed", org, map,
                 configs, n_fail);
      end
    end
    $display("%0d passed, %0d failed", n_pass, n_fail);
    if (n_fail != 0) $fatal(1, "tb_map failed");
    $finish;
  end

  // Stop a run that no longer makes progress: the cycle watchdog fails the test
  int unsigned wd_cycles = 0;
  int unsigned wd_limit = 60000;
  initial begin
    if ($value$plusargs("max_cycles=%d", wd_limit)) $display("tb_map: cycle watchdog at %0d cycles", wd_limit);
  end
  always @(posedge clk) begin
    wd_cycles <= wd_cycles + 1;
    if (wd_cycles == wd_limit) begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_map: cycle watchdog expired after %0d cycles", wd_limit);
    end
  end
  final $display("tb_map: %0d cycles", wd_cycles);

endmodule
