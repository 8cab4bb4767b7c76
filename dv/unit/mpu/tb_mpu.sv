// Self-checking testbench of the MPU registers and permission lookup against a model written from the protection notes.
module tb_mpu;
  import nd_pkg::*;
  import nd_mpu_pkg::*;

  localparam int unsigned Layouts = 400;
  localparam int unsigned Probes = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed < 20) $display("FAIL at %0t: %s", $time, what);
    end
  endfunction

  // DEVICE UNDER TEST
  logic                    csr_we = 1'b0;
  logic     [CsrAddrW-1:0] csr_addr = '0;
  logic     [        31:0] csr_wdata = '0;
  logic     [        31:0] csr_rdata;
  mpu_cfg_t                cfg;
  logic     [        31:0] probe_addr = '0;
  logic                    probe_sup = 1'b0;
  access_e                 probe_access = AccRead;
  logic                    allowed;

  nd_mpu dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .csr_we_i   (csr_we),
      .csr_addr_i (csr_addr),
      .csr_wdata_i(csr_wdata),
      .csr_rdata_o(csr_rdata),
      .cfg_o      (cfg)
  );

  nd_mpu_check u_check (
      .cfg_i       (cfg),
      .granule_i   (probe_addr[31:5]),
      .supervisor_i(probe_sup),
      .access_i    (probe_access),
      .allowed_o   (allowed)
  );

  // MODEL
  // Registers as software wrote them, and the permission rule applied to a
  // byte address.
  logic [31:0] m_base [8];
  logic [31:0] m_limit[8];
  logic [31:0] m_cfg  [8];
  logic        m_on;

  function automatic logic [31:0] model_read(int addr);
    int n;
    n = (addr - 'h080) / 4;
    if (addr == 'h083) return {31'b0, m_on};
    if (addr < 'h080 || addr > 'h09f) return '0;
    case ((addr - 'h080) % 4)
      0: return m_base[n] & 32'hffff_ffe0;
      1: return m_limit[n] & 32'hffff_ffe0;
      2: return m_cfg[n] & 32'h0000_00f7;
      default: return '0;
    endcase
  endfunction

  function automatic bit model_allowed(logic [31:0] addr, bit sup, int access);
    int bit_index;
    if (!m_on) return 1;
    bit_index = (sup ? 4 : 0) + access;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] first;
      logic [31:0] last;
      first = m_base[n] & 32'hffff_ffe0;
      last  = m_limit[n] | 32'h0000_001f;
      if (m_cfg[n][7] && addr >= first && addr <= last) return m_cfg[n][bit_index];
    end
    return sup;
  endfunction

  task automatic write_csr(int addr, logic [31:0] wdata);
    @(negedge clk);
    csr_we = 1'b1;
    csr_addr = CsrAddrW'(addr);
    csr_wdata = wdata;
    @(negedge clk);
    csr_we = 1'b0;
    if (addr == 'h083) m_on = wdata[0];
    else if (addr >= 'h080 && addr <= 'h09f) begin
      case ((addr - 'h080) % 4)
        0: m_base[(addr-'h080)/4] = wdata;
        1: m_limit[(addr-'h080)/4] = wdata;
        2: m_cfg[(addr-'h080)/4] = wdata;
        default: ;
      endcase
    end
  endtask

  task automatic read_all();
    for (int addr = 'h070; addr <= 'h0a3; addr++) begin
      csr_addr = CsrAddrW'(addr);
      #1;
      check(csr_rdata == model_read(addr), $sformatf(
            "CSR %h reads %h, expected %h", addr, csr_rdata, model_read(addr)));
    end
  endtask

  // a probe near a region edge or anywhere
  function automatic logic [31:0] pick_address();
    int n;
    logic [31:0] edge_addr;
    n = $urandom_range(0, 7);
    edge_addr = $urandom_range(0, 1) ? m_base[n] & 32'hffff_ffe0 : m_limit[n] | 32'h1f;
    case ($urandom_range(
        0, 3
    ))
      0: return {$urandom()};
      1: return edge_addr + 32'($urandom_range(0, 63)) - 32'd32;
      default: return edge_addr + 32'($urandom_range(0, 3)) - 32'd1;
    endcase
  endfunction

  task automatic probe(logic [31:0] addr, bit sup, int access);
    bit expect_ok;
    probe_addr = addr;
    probe_sup = sup;
    probe_access = access_e'(access);
    #1;
    expect_ok = model_allowed(addr, sup, access);
    check(allowed == expect_ok, $sformatf(
          "address %h %s access %0d: allowed %b, expected %b",
          addr,
          sup ? "supervisor" : "user",
          access,
          allowed,
          expect_ok
          ));
  endtask

  int n_denied = 0;
  int n_granted = 0;

  task automatic random_layout();
    // a compact address window makes overlaps likely
    logic [31:0] window;
    window = $urandom_range(0, 1) ? 32'h0002_0000 : {$urandom()} & 32'hfff0_0000;
    for (int n = 0; n < 8; n++) begin
      logic [31:0] base;
      base = window + ($urandom_range(0, 'h3ff) << 2);
      write_csr('h080 + 4 * n, base | 32'($urandom_range(0, 31)));
      write_csr('h081 + 4 * n, base + ($urandom_range(0, 'h1ff) << 2) - ($urandom_range(0, 7
                ) == 0 ? 32'h100 : 0));
      write_csr('h082 + 4 * n, {$urandom()});
    end
    write_csr('h083, $urandom_range(0, 5) != 0);
    for (int p = 0; p < Probes; p++) begin
      bit sup;
      int access;
      logic [31:0] addr;
      addr = pick_address();
      sup = $urandom_range(0, 1);
      access = $urandom_range(0, 2);
      probe(addr, sup, access);
      if (allowed) n_granted++;
      else n_denied++;
    end
  endtask

  task automatic directed();
    // after reset: everything allowed, every register zero
    for (int a = 0; a < 3; a++) begin
      probe(32'h0000_0000, 0, a);
      probe(32'h8000_0000, 1, a);
    end
    read_all();

    // enabled with no region: supervisor everything, user nothing
    write_csr('h083, 32'h1);
    for (int a = 0; a < 3; a++) begin
      probe(32'h0002_0000, 1, a);
      check(allowed, "supervisor denied outside every region");
      probe(32'h0002_0000, 0, a);
      check(!allowed, "user allowed outside every region");
    end

    // region 3 user read only over 0x20100..0x201ff, region 1 on top of its
    // first granule grants user write only: region 1 wins there
    write_csr('h08c, 32'h0002_0100);
    write_csr('h08d, 32'h0002_01e0);
    write_csr('h08e, 32'h0000_0081);
    write_csr('h084, 32'h0002_0100);
    write_csr('h085, 32'h0002_0100);
    write_csr('h086, 32'h0000_0082);
    probe(32'h0002_011f, 0, 0);
    check(!allowed, "lower region did not win the overlap");
    probe(32'h0002_0120, 0, 0);
    check(allowed, "user read denied in region 3");
    probe(32'h0002_01ff, 0, 0);
    check(allowed, "last byte of the limit granule not covered");
    probe(32'h0002_0200, 0, 0);
    check(!allowed, "byte past the limit granule covered");
    probe(32'h0002_00ff, 0, 0);
    check(!allowed, "byte before the base covered");
    probe(32'h0002_0150, 1, 1);
    check(!allowed, "supervisor write allowed by a region without it");
    read_all();
    write_csr('h083, 32'h0);
    probe(32'h0002_0150, 1, 1);
    check(allowed, "MPUCTL clear did not switch the checks off");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int n = 0; n < 8; n++) begin
      m_base[n]  = '0;
      m_limit[n] = '0;
      m_cfg[n]   = '0;
    end
    m_on = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    directed();
    for (int l = 0; l < Layouts; l++) begin
      random_layout();
      if (l % 50 == 0) read_all();
    end
    check(n_denied > 1000 && n_granted > 1000, $sformatf(
          "%0d probes denied, %0d granted", n_denied, n_granted));
    $display("mpu: %0d probes denied, %0d granted", n_denied, n_granted);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mpu: %0d checks failed", failed);
    $finish;
  end

endmodule
