// Debug module testbench, driven over APB against hart and system bus models
module tb_debug #(
    parameter int CLUSTERS = 4,
    parameter int CORES = 4,
    parameter int LATENCY = 0
);

  localparam int HARTS = CLUSTERS * CORES;
  localparam logic [31:0] BOOT = 32'h8000_1000;
  localparam logic [11:0] APB_BOOT_ADDR = 12'h010;
  localparam logic [11:0] APB_FETCH_EN = 12'h014;
  localparam logic [11:0] APB_DMI = 12'h400;

  // DMI registers
  localparam int DATA0 = 'h04;
  localparam int DATA1 = 'h05;
  localparam int DMCONTROL = 'h10;
  localparam int DMSTATUS = 'h11;
  localparam int HARTINFO = 'h12;
  localparam int ABSTRACTCS = 'h16;
  localparam int COMMAND = 'h17;
  localparam int ABSTRACTAUTO = 'h18;
  localparam int PROGBUF0 = 'h20;
  localparam int SBCS = 'h38;
  localparam int SBADDRESS0 = 'h39;
  localparam int SBDATA0 = 'h3C;
  localparam int HALTSUM0 = 'h40;

  // dmstatus bits, all/any pairs
  localparam int HAVERESET = 18;
  localparam int RESUMEACK = 16;
  localparam int NONEXISTENT = 14;
  localparam int UNAVAIL = 12;
  localparam int RUNNING = 10;
  localparam int HALTED = 8;

  // Command errors
  localparam int CMDERR_BUSY = 1;
  localparam int CMDERR_NOT_SUPPORTED = 2;
  localparam int CMDERR_EXCEPTION = 3;
  localparam int CMDERR_HALT_RESUME = 4;

  // System bus errors and sbcs bits
  localparam int SBERROR_ADDRESS = 2;
  localparam int SBERROR_ALIGNMENT = 3;
  localparam int SBERROR_SIZE = 4;
  localparam int SB_BUSYERROR = 22;
  localparam int SB_BUSY = 21;

  localparam logic [15:0] REG_GPR = 16'h1000;
  localparam logic [15:0] REG_DCSR = 16'h07B0;
  localparam logic [15:0] REG_DPC = 16'h07B1;
  localparam logic [15:0] REG_MSCRATCH = 16'h0340;
  localparam logic [15:0] REG_MHARTID = 16'h0F14;

  localparam int POLL_LIMIT = 200;

  logic clk;
  logic rst_n;
  int   cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // APB block and debug module, wired as in the top level
  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic [31:0] boot_addr;
  logic [CLUSTERS-1:0][CORES-1:0] fetch_enable;
  logic [CLUSTERS-1:0] power_request;
  logic [CLUSTERS-1:0][7:0] doorbell_set;
  logic [CLUSTERS-1:0] irq;

  logic dmi_valid;
  logic dmi_write;
  logic [6:0] dmi_addr;
  logic [31:0] dmi_wdata;
  logic dmi_rsp_valid;
  logic [31:0] dmi_rsp_rdata;

  logic ndmreset;
  logic [HARTS-1:0] halt_req;
  logic [HARTS-1:0] resume_req;
  logic [HARTS-1:0] halted;
  logic [HARTS-1:0] unavailable;
  logic [HARTS-1:0] reg_valid;
  logic reg_write;
  logic [15:0] reg_num;
  logic [31:0] reg_wdata;
  logic [HARTS-1:0] reg_done;
  logic [HARTS-1:0][31:0] reg_rdata;
  logic [HARTS-1:0] reg_err;

  logic sba_valid;
  logic sba_we;
  logic [31:0] sba_addr;
  logic [31:0] sba_wdata;
  logic sba_ready;
  logic sba_rsp_valid;
  logic [31:0] sba_rsp_rdata;
  logic sba_rsp_err;

  fm_apb_regs #(
      .CLUSTERS(CLUSTERS),
      .CORES   (CORES)
  ) u_apb_regs (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_psel         (psel),
      .i_penable      (penable),
      .i_pwrite       (pwrite),
      .i_paddr        (paddr),
      .i_pwdata       (pwdata),
      .i_pstrb        (pstrb),
      .o_pready       (pready),
      .o_prdata       (prdata),
      .o_pslverr      (pslverr),
      .o_boot_addr    (boot_addr),
      .o_fetch_enable (fetch_enable),
      .o_power_request(power_request),
      .o_doorbell_set (doorbell_set),
      .i_host_irq_set ('0),
      .o_irq          (irq),
      .i_qreq_n       ('1),
      .i_qaccept_n    ('1),
      .i_qdeny        ('0),
      .o_dmi_valid    (dmi_valid),
      .o_dmi_write    (dmi_write),
      .o_dmi_addr     (dmi_addr),
      .o_dmi_wdata    (dmi_wdata),
      .i_dmi_rsp_valid(dmi_rsp_valid),
      .i_dmi_rsp_rdata(dmi_rsp_rdata)
  );

  fm_debug #(
      .HARTS(HARTS)
  ) u_debug (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_dmi_valid    (dmi_valid),
      .i_dmi_write    (dmi_write),
      .i_dmi_addr     (dmi_addr),
      .i_dmi_wdata    (dmi_wdata),
      .o_dmi_rsp_valid(dmi_rsp_valid),
      .o_dmi_rsp_rdata(dmi_rsp_rdata),
      .o_ndmreset     (ndmreset),
      .o_halt_req     (halt_req),
      .o_resume_req   (resume_req),
      .i_halted       (halted),
      .i_unavailable  (unavailable),
      .o_reg_valid    (reg_valid),
      .o_reg_write    (reg_write),
      .o_reg_num      (reg_num),
      .o_reg_wdata    (reg_wdata),
      .i_reg_done     (reg_done),
      .i_reg_rdata    (reg_rdata),
      .i_reg_err      (reg_err),
      .o_sba_valid    (sba_valid),
      .o_sba_we       (sba_we),
      .o_sba_addr     (sba_addr),
      .o_sba_wdata    (sba_wdata),
      .i_sba_ready    (sba_ready),
      .i_sba_rsp_valid(sba_rsp_valid),
      .i_sba_rsp_rdata(sba_rsp_rdata),
      .i_sba_rsp_err  (sba_rsp_err)
  );

  tb_debug_harts #(
      .CLUSTERS(CLUSTERS),
      .CORES   (CORES),
      .LATENCY (LATENCY)
  ) u_harts (
      .clk         (clk),
      .rst_n       (rst_n),
      .boot_addr   (boot_addr),
      .fetch_enable(fetch_enable),
      .ndmreset    (ndmreset),
      .halt_req    (halt_req),
      .resume_req  (resume_req),
      .halted      (halted),
      .unavailable (unavailable),
      .reg_valid   (reg_valid),
      .reg_write   (reg_write),
      .reg_num     (reg_num),
      .reg_wdata   (reg_wdata),
      .reg_done    (reg_done),
      .reg_rdata   (reg_rdata),
      .reg_err     (reg_err)
  );

  tb_debug_memory u_memory (
      .clk          (clk),
      .rst_n        (rst_n),
      .sba_valid    (sba_valid),
      .sba_we       (sba_we),
      .sba_addr     (sba_addr),
      .sba_wdata    (sba_wdata),
      .sba_ready    (sba_ready),
      .sba_rsp_valid(sba_rsp_valid),
      .sba_rsp_rdata(sba_rsp_rdata),
      .sba_rsp_err  (sba_rsp_err)
  );

  // Bookkeeping
  string test_name;
  int test_failures;
  int passed;
  int failed;
  int checks;
  int apb_waits;
  bit tb_ndmreset;
  logic [HARTS-1:0] fetch_mask;

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      test_failures++;
      $display("FAIL %s: %s (cycle %0d)", test_name, what, cycle);
    end
  endtask

  task automatic begin_test(string name);
    test_name = name;
    test_failures = 0;
  endtask

  task automatic end_test();
    if (test_failures == 0) begin
      passed++;
      $display("PASS %s", test_name);
    end else begin
      failed++;
    end
  endtask

  // APB host
  task automatic apb_transfer(bit write, logic [11:0] addr, logic [31:0] wdata, logic [3:0] strobe,
                              output logic [31:0] rdata, output bit error);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strobe : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    apb_waits = 0;
    forever begin
      @(posedge clk);
      if (pready) break;
      apb_waits++;
      if (apb_waits > 1000) begin
        $display("tb_debug: APB watchdog at 0x%03x", addr);
        $display("tb_debug: %0d passed, %0d failed", passed, failed + 1);
        $fatal(1, "APB watchdog");
      end
    end
    rdata = prdata;
    error = pslverr;

    // Leave one idle cycle between transfers. Verilator can apply NBAs to psel
    // from two task calls in one time step in the wrong order.
    psel <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic dmi_store(int register, logic [31:0] value);
    logic [31:0] unused;
    bit error;
    apb_transfer(1'b1, APB_DMI + 12'(4 * register), value, 4'hF, unused, error);
    check(!error, $sformatf("DMI write of 0x%02x answered with PSLVERR", register));
  endtask

  task automatic dmi_load(int register, output logic [31:0] value);
    bit error;
    apb_transfer(1'b0, APB_DMI + 12'(4 * register), '0, 4'h0, value, error);
    check(!error, $sformatf("DMI read of 0x%02x answered with PSLVERR", register));
  endtask

  task automatic expect_dmi(int register, logic [31:0] mask, logic [31:0] value, string what);
    logic [31:0] got;
    dmi_load(register, got);
    check((got & mask) == (value & mask), $sformatf(
          "%s: read 0x%08x, expected 0x%08x under mask 0x%08x", what, got, value, mask));
  endtask

  // Register encodings
  function automatic logic [31:0] control(int hartsel, bit haltreq = 0, bit resumereq = 0,
                                          bit ackhavereset = 0, bit ndm = 0, bit active = 1);
    return {haltreq, resumereq, 1'b0, ackhavereset, 2'b00, 10'(hartsel), 10'd0, 4'd0, ndm, active};
  endfunction

  function automatic logic [31:0] access_register(bit write, logic [15:0] regno, bit transfer = 1,
                                                  logic [2:0] aarsize = 3'd2, bit postexec = 0,
                                                  bit postincrement = 0, logic [7:0] cmdtype = 0);
    return {cmdtype, 1'b0, aarsize, postincrement, postexec, transfer, write, regno};
  endfunction

  function automatic logic [31:0] sbcs_value(bit readonaddr = 0, logic [2:0] access = 3'd2,
                                             bit autoincrement = 0, bit readondata = 0,
                                             bit clear_errors = 1);
    return {
      3'd0,
      6'd0,
      clear_errors,
      1'b0,
      readonaddr,
      access,
      autoincrement,
      readondata,
      clear_errors ? 3'd7 : 3'd0,
      12'd0
    };
  endfunction

  // Hart state expected by the debugger
  function automatic bit model_halted(int h);
    return u_harts.model_halted[h];
  endfunction

  task automatic select(int h);
    dmi_store(DMCONTROL, control(h, .ndm(tb_ndmreset)));
  endtask

  task automatic poll_status(int bit_index, bit value, string what, output bit ok);
    logic [31:0] status;
    ok = 1'b0;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      dmi_load(DMSTATUS, status);
      if (status[bit_index+1] == value && status[bit_index] == value) begin
        ok = 1'b1;
        break;
      end
    end
    check(ok, $sformatf("%s: dmstatus bit %0d never read %0d", what, bit_index, value));
  endtask

  task automatic halt(int h);
    bit ok;
    dmi_store(DMCONTROL, control(h, .haltreq(1), .ndm(tb_ndmreset)));
    poll_status(HALTED, 1'b1, $sformatf("halt of hart %0d", h), ok);
    dmi_store(DMCONTROL, control(h, .ndm(tb_ndmreset)));
    check(model_halted(h), $sformatf("hart %0d is not halted in the model", h));
  endtask

  task automatic resume(int h);
    bit ok;
    int resumes;
    resumes = u_harts.resumes[h];
    dmi_store(DMCONTROL, control(h, .resumereq(1), .ndm(tb_ndmreset)));
    poll_status(RESUMEACK, 1'b1, $sformatf("resume of hart %0d", h), ok);
    check(u_harts.resumes[h] == resumes + 1, $sformatf(
          "hart %0d resumed %0d times, expected once", h, u_harts.resumes[h] - resumes));
  endtask

  task automatic wait_command(output logic [2:0] cmderr);
    logic [31:0] value;
    for (int i = 0; i < POLL_LIMIT; i++) begin
      dmi_load(ABSTRACTCS, value);
      if (!value[12]) break;
    end
    check(!value[12], "abstract command still busy");
    cmderr = value[10:8];
  endtask

  // Runs one access register command on the selected hart. Any error is
  // returned and cleared.
  task automatic register_command(bit write, logic [15:0] regno, logic [31:0] wdata,
                                  output logic [31:0] rdata, output logic [2:0] cmderr);
    if (write) dmi_store(DATA0, wdata);
    dmi_store(COMMAND, access_register(write, regno));
    wait_command(cmderr);
    if (cmderr != 0) dmi_store(ABSTRACTCS, 32'h0000_0700);
    rdata = '0;
    if (!write && cmderr == 0) dmi_load(DATA0, rdata);
  endtask

  task automatic write_register(int h, logic [15:0] regno, logic [31:0] value);
    logic [31:0] unused;
    logic [ 2:0] cmderr;
    register_command(1'b1, regno, value, unused, cmderr);
    check(cmderr == 0, $sformatf(
          "write of register 0x%04x on hart %0d gave cmderr %0d", regno, h, cmderr));
  endtask

  task automatic read_register(int h, logic [15:0] regno, output logic [31:0] value);
    logic [2:0] cmderr;
    register_command(1'b0, regno, '0, value, cmderr);
    check(cmderr == 0, $sformatf(
          "read of register 0x%04x on hart %0d gave cmderr %0d", regno, h, cmderr));
  endtask

  task automatic expect_command_error(logic [31:0] command, int expected, string what);
    logic [2:0] cmderr;
    int access_counts[HARTS];
    for (int h = 0; h < HARTS; h++) access_counts[h] = u_harts.accesses[h];
    dmi_store(COMMAND, command);
    wait_command(cmderr);
    check(cmderr == 3'(expected), $sformatf("%s: cmderr %0d, expected %0d", what, cmderr, expected
          ));
    if (expected != CMDERR_EXCEPTION) begin
      for (int h = 0; h < HARTS; h++) begin
        check(u_harts.accesses[h] == access_counts[h], $sformatf("%s reached hart %0d", what, h));
      end
    end
    dmi_store(ABSTRACTCS, 32'h0000_0700);
    expect_dmi(ABSTRACTCS, 32'h0000_0700, 32'h0, $sformatf("cmderr cleared after %s", what));
  endtask

  // System bus helpers
  task automatic wait_sba(output logic [31:0] sbcs);
    for (int i = 0; i < POLL_LIMIT; i++) begin
      dmi_load(SBCS, sbcs);
      if (!sbcs[SB_BUSY]) break;
    end
    check(!sbcs[SB_BUSY], "system bus access still busy");
  endtask

  task automatic sba_write(logic [31:0] addr, logic [31:0] data, output logic [2:0] sberror);
    logic [31:0] sbcs;
    dmi_store(SBCS, sbcs_value());
    dmi_store(SBADDRESS0, addr);
    dmi_store(SBDATA0, data);
    wait_sba(sbcs);
    sberror = sbcs[14:12];
    if (sberror != 0) dmi_store(SBCS, sbcs_value());
  endtask

  task automatic sba_read(logic [31:0] addr, output logic [31:0] data, output logic [2:0] sberror);
    logic [31:0] sbcs;
    dmi_store(SBCS, sbcs_value(.readonaddr(1)));
    dmi_store(SBADDRESS0, addr);
    wait_sba(sbcs);
    sberror = sbcs[14:12];
    dmi_load(SBDATA0, data);
    if (sberror != 0) dmi_store(SBCS, sbcs_value());
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Tests

  task automatic test_reset_values();
    int zero_registers[5] = '{DATA1, COMMAND, ABSTRACTAUTO, PROGBUF0, 'h7F};
    logic [31:0] value;
    bit error;
    int waits;
    begin_test("register values after reset");
    expect_dmi(DMCONTROL, '1, 32'h0, "dmcontrol after reset");
    expect_dmi(DMSTATUS, 32'h0000_00FF, 32'h0000_0082, "dmstatus version and authenticated");
    dmi_store(DMCONTROL, control(0));
    expect_dmi(DMCONTROL, '1, 32'h1, "dmcontrol with dmactive");
    check(apb_waits >= 1, "a DMI access took no wait state");
    apb_transfer(1'b0, 12'h000, '0, 4'h0, value, error);
    check(apb_waits == 0, "a host register access took a wait state");
    expect_dmi(DMSTATUS, 32'h000C_0000, 32'h000C_0000, "havereset after the block reset");
    expect_dmi(ABSTRACTCS, '1, 32'h0000_0001, "abstractcs: datacount 1, no program buffer");
    expect_dmi(HARTINFO, '1, 32'h0, "hartinfo");
    expect_dmi(SBCS, '1, 32'h2004_0404, "sbcs: version 1, 32-bit accesses, 32 address bits");
    expect_dmi(SBADDRESS0, '1, 32'h0, "sbaddress0");
    expect_dmi(SBDATA0, '1, 32'h0, "sbdata0");
    foreach (u_harts.in_reset[c]) check(!u_harts.in_reset[c], "cluster still in reset");

    // Unimplemented registers read as zero
    foreach (zero_registers[i]) begin
      expect_dmi(zero_registers[i], '1, 32'h0, $sformatf("DMI register 0x%02x", zero_registers[i]));
    end

    // Bad host accesses
    apb_transfer(1'b0, 12'h600, '0, 4'h0, value, error);
    check(error && value == 0, "a read beyond DMI register 127 was not an error");
    dmi_store(DATA0, 32'h1111_2222);
    apb_transfer(1'b1, APB_DMI + 12'(4 * DATA0), 32'h3333_4444, 4'h7, value, error);
    check(error, "a DMI write with a strobe clear was not an error");
    expect_dmi(DATA0, '1, 32'h1111_2222, "data0 after a write with a strobe clear");

    // hartsel keeps its implemented bits and the end is nonexistent
    dmi_store(DMCONTROL, control(10'h3FF));
    dmi_load(DMCONTROL, value);
    waits = int'(value[25:16]);
    check(waits >= HARTS - 1 && ((waits + 1) & waits) == 0, $sformatf(
          "hartsel reads back 0x%03x", waits));
    expect_dmi(DMSTATUS, 32'h0000_FF00, 32'h0000_C000, "dmstatus of a nonexistent hart");
    dmi_store(DMCONTROL, control(HARTS));
    expect_dmi(DMSTATUS, 32'h0000_FF00, 32'h0000_C000, "dmstatus of the first nonexistent hart");
    expect_command_error(access_register(1'b0, REG_GPR + 1), CMDERR_HALT_RESUME,
                         "a command to a nonexistent hart");
    select(0);
    expect_dmi(DMSTATUS, 32'h0000_FF00, 32'h0000_0C00, "dmstatus of hart 0 running");
    dmi_store(DMCONTROL, control(0, .ackhavereset(1)));
    expect_dmi(DMSTATUS, 32'h000C_0000, 32'h0, "havereset after ackhavereset");
    dmi_store(DMCONTROL, control(1));
    expect_dmi(DMSTATUS, 32'h000C_0000, 32'h000C_0000, "havereset of hart 1 untouched");
    end_test();
  endtask

  task automatic test_halt_resume();
    logic [31:0] value;
    logic [HARTS-1:0] expected;
    begin_test("halt and resume of every hart");
    for (int h = 0; h < HARTS; h++) begin
      halt(h);
      expect_dmi(DMSTATUS, 32'h0000_FF00, 32'h0000_0300, $sformatf("dmstatus of halted hart %0d", h
                 ));
      read_register(h, REG_DPC, value);
      check(value == u_harts.dpc[h], $sformatf(
            "dpc of hart %0d reads 0x%08x, model 0x%08x", h, value, u_harts.dpc[h]));
      if (!fetch_mask[h]) begin
        check(value == BOOT, $sformatf("hart %0d halted before fetch enable at 0x%08x", h, value));
      end
      read_register(h, REG_DCSR, value);
      check(value[8:6] == 3'd3, $sformatf("dcsr cause of hart %0d is %0d", h, value[8:6]));
      read_register(h, REG_MHARTID, value);
      check(value == 32'(h), $sformatf("mhartid of hart %0d reads %0d", h, value));
      expected = '0;
      for (int g = 0; g < HARTS; g++) expected[g] = model_halted(g);
      expect_dmi(HALTSUM0, '1, 32'(expected), "haltsum0");
    end
    for (int h = HARTS - 1; h >= 0; h--) begin
      resume(h);
      expect_dmi(DMSTATUS, 32'h0000_0F00, 32'h0000_0C00, $sformatf("dmstatus of resumed hart %0d", h
                 ));
      check(!model_halted(h), $sformatf("hart %0d still halted in the model", h));
    end
    expect_dmi(HALTSUM0, '1, 32'h0, "haltsum0 with every hart running");

    // A resume request to a running hart is acknowledged without effect
    begin
      int resumes = u_harts.resumes[0];
      bit ok;
      dmi_store(DMCONTROL, control(0, .resumereq(1)));
      poll_status(RESUMEACK, 1'b1, "resume of a running hart", ok);
      check(u_harts.resumes[0] == resumes, "a running hart was resumed");
    end
    end_test();
  endtask

  task automatic test_registers();
    logic [31:0] value;
    logic [31:0] data;
    int h;
    begin_test("abstract GPR and CSR access");
    h = HARTS - 1;
    halt(h);
    for (int r = 0; r < 32; r++) begin
      data = $urandom;
      write_register(h, REG_GPR + 16'(r), data);
      check(u_harts.gpr[h][r] == ((r == 0) ? 32'd0 : data), $sformatf(
            "x%0d of hart %0d holds 0x%08x after writing 0x%08x", r, h, u_harts.gpr[h][r], data));
      read_register(h, REG_GPR + 16'(r), value);
      check(value == ((r == 0) ? 32'd0 : data), $sformatf(
            "x%0d of hart %0d reads 0x%08x", r, h, value));
    end
    data = $urandom;
    write_register(h, REG_MSCRATCH, data);
    read_register(h, REG_MSCRATCH, value);
    check(value == data && u_harts.mscratch[h] == data, "mscratch write and read");
    write_register(h, REG_DPC, 32'h8000_2222);
    read_register(h, REG_DPC, value);
    check(value == 32'h8000_2222, $sformatf("dpc reads 0x%08x", value));

    // transfer=0 does nothing and succeeds
    data = u_harts.accesses[h];
    dmi_store(COMMAND, access_register(1'b1, REG_GPR + 5, .transfer(0), .aarsize(3'd7)));
    wait_command(value[2:0]);
    check(value[2:0] == 0, "a command without transfer failed");
    check(u_harts.accesses[h] == int'(data), "a command without transfer reached the hart");
    resume(h);
    end_test();
  endtask

  task automatic test_command_errors();
    logic [31:0] value;
    logic [2:0] cmderr;
    int h;
    begin_test("unsupported and failing commands");
    h = 0;
    select(h);
    expect_command_error(access_register(1'b0, REG_GPR + 2), CMDERR_HALT_RESUME,
                         "a command to a running hart");
    halt(h);
    expect_command_error(access_register(1'b0, REG_GPR + 2, .postexec(1)), CMDERR_NOT_SUPPORTED,
                         "postexec");
    expect_command_error(access_register(1'b0, REG_GPR + 2, .aarsize(3'd3)), CMDERR_NOT_SUPPORTED,
                         "aarsize 3");
    expect_command_error(access_register(1'b0, REG_GPR + 2, .aarsize(3'd1)), CMDERR_NOT_SUPPORTED,
                         "aarsize 1");
    expect_command_error(access_register(1'b0, REG_GPR + 2, .postincrement(1)),
                         CMDERR_NOT_SUPPORTED, "aarpostincrement");
    expect_command_error(access_register(1'b0, REG_GPR + 2, .cmdtype(8'd1)), CMDERR_NOT_SUPPORTED,
                         "quick access");
    expect_command_error(access_register(1'b0, REG_GPR + 2, .cmdtype(8'd2)), CMDERR_NOT_SUPPORTED,
                         "access memory");
    expect_command_error(access_register(1'b0, 16'h1020), CMDERR_EXCEPTION,
                         "a floating-point register");
    expect_command_error(access_register(1'b0, 16'hC000), CMDERR_EXCEPTION, "a custom register");
    expect_command_error(access_register(1'b1, REG_MHARTID), CMDERR_EXCEPTION,
                         "a write to mhartid");

    // A set cmderr blocks the next command until cleared
    dmi_store(COMMAND, access_register(1'b0, REG_GPR + 2, .postexec(1)));
    value = u_harts.accesses[h];
    dmi_store(COMMAND, access_register(1'b0, REG_GPR + 3));
    wait_command(cmderr);
    check(cmderr == CMDERR_NOT_SUPPORTED, $sformatf("cmderr %0d after two commands", cmderr));
    check(u_harts.accesses[h] == int'(value), "a command ran while cmderr was set");
    dmi_store(ABSTRACTCS, 32'h0000_0200);
    expect_dmi(ABSTRACTCS, 32'h0000_0700, 32'h0, "cmderr cleared by writing its bits");

    // Accesses while busy
    u_harts.done_delay = 24;
    dmi_store(COMMAND, access_register(1'b0, REG_GPR + 7));
    expect_dmi(ABSTRACTCS, 32'h0000_1700, 32'h0000_1000, "busy while the hart answers");
    dmi_store(DATA0, 32'hDEAD_BEEF);
    dmi_store(COMMAND, access_register(1'b0, REG_GPR + 8));
    wait_command(cmderr);
    check(cmderr == CMDERR_BUSY, $sformatf("cmderr %0d after accesses while busy", cmderr));
    dmi_store(ABSTRACTCS, 32'h0000_0700);
    u_harts.done_delay = 0;
    dmi_load(DATA0, value);
    check(value == u_harts.gpr[h][7], $sformatf("data0 reads 0x%08x after the busy command", value
          ));
    read_register(h, REG_GPR + 8, value);
    check(value == u_harts.gpr[h][8], "x8 read after clearing cmderr");
    resume(h);
    end_test();
  endtask

  task automatic test_step();
    logic [31:0] value;
    bit ok;
    int h;
    begin_test("single step");
    h = 1;
    halt(h);
    read_register(h, REG_DCSR, value);
    write_register(h, REG_DCSR, value | 32'h4);
    for (int i = 0; i < 3; i++) begin
      dmi_store(DMCONTROL, control(h, .resumereq(1)));
      poll_status(RESUMEACK, 1'b1, "resume for a step", ok);
      poll_status(HALTED, 1'b1, "halt after a step", ok);
      read_register(h, REG_DCSR, value);
      check(value[8:6] == 3'd4, $sformatf("dcsr cause after a step is %0d", value[8:6]));
    end
    write_register(h, REG_DCSR, value & ~32'h4);
    resume(h);
    expect_dmi(DMSTATUS, 32'h0000_0F00, 32'h0000_0C00, "running after clearing step");
    end_test();
  endtask

  task automatic test_system_bus();
    logic [31:0] value;
    logic [31:0] sbcs;
    logic [2:0] sberror;
    logic [31:0] base;
    logic [31:0] words[8];
    int responses;
    begin_test("system bus access");
    base = 32'h1C00_0100;
    sba_write(base, 32'hCAFE_0001, sberror);
    check(sberror == 0, $sformatf("write gave sberror %0d", sberror));
    check(u_memory.peek(base) == 32'hCAFE_0001, "write did not reach memory");
    sba_read(base, value, sberror);
    check(sberror == 0 && value == 32'hCAFE_0001, $sformatf(
          "read gave 0x%08x, sberror %0d", value, sberror));
    sba_read(base + 4, value, sberror);
    check(sberror == 0 && value == u_memory.peek(base + 4), "read of an unwritten word");

    // Burst write and read with autoincrement
    foreach (words[i]) words[i] = $urandom;
    dmi_store(SBCS, sbcs_value(.autoincrement(1)));
    dmi_store(SBADDRESS0, base + 32'h40);
    foreach (words[i]) begin
      dmi_store(SBDATA0, words[i]);
      wait_sba(sbcs);
    end
    expect_dmi(SBADDRESS0, '1, base + 32'h60, "sbaddress0 after eight autoincremented writes");
    foreach (words[i]) check(u_memory.peek(base + 32'h40 + 32'(4 * i)) == words[i], "burst write");
    dmi_store(SBCS, sbcs_value(.readonaddr(1), .autoincrement(1), .readondata(1)));
    dmi_store(SBADDRESS0, base + 32'h40);
    foreach (words[i]) begin
      wait_sba(sbcs);
      dmi_load(SBDATA0, value);
      check(value == words[i], $sformatf("burst read word %0d: 0x%08x", i, value));
    end
    wait_sba(sbcs);
    expect_dmi(SBADDRESS0, '1, base + 32'h64, "sbaddress0 after nine autoincremented reads");
    check(sbcs[14:12] == 0, "burst read error");

    // Error response
    responses = u_memory.responses;
    sba_write(32'h4000_0000, 32'h1, sberror);
    check(sberror == SBERROR_ADDRESS, $sformatf(
          "write to an error address gave sberror %0d", sberror));
    dmi_store(SBCS, sbcs_value(.readonaddr(1), .autoincrement(1), .clear_errors(0)));
    dmi_store(SBADDRESS0, 32'h4000_0010);
    wait_sba(sbcs);
    check(sbcs[14:12] == SBERROR_ADDRESS, "read error not reported");
    expect_dmi(SBADDRESS0, '1, 32'h4000_0010, "sbaddress0 does not move on an error");
    dmi_store(SBADDRESS0, base);
    dmi_store(SBDATA0, 32'h7777_7777);
    wait_sba(sbcs);
    check(u_memory.responses == responses + 2, "an access started while sberror was set");
    check(u_memory.peek(base) == 32'hCAFE_0001, "a write went out while sberror was set");
    dmi_store(SBCS, sbcs_value());
    expect_dmi(SBCS, 32'h0040_7000, 32'h0, "sberror cleared");

    // Misaligned address and unsupported size are caught before the bus
    responses = u_memory.requests;
    sba_write(base + 2, 32'h1, sberror);
    check(sberror == SBERROR_ALIGNMENT, $sformatf("misaligned write gave sberror %0d", sberror));
    dmi_store(SBCS, sbcs_value(.access(3'd0)));
    dmi_store(SBADDRESS0, base);
    dmi_store(SBDATA0, 32'h1);
    wait_sba(sbcs);
    check(sbcs[14:12] == SBERROR_SIZE, $sformatf("8-bit write gave sberror %0d", sbcs[14:12]));
    dmi_store(SBCS, sbcs_value(.readonaddr(1), .access(3'd3)));
    dmi_store(SBADDRESS0, base);
    wait_sba(sbcs);
    check(sbcs[14:12] == SBERROR_SIZE, $sformatf("64-bit read gave sberror %0d", sbcs[14:12]));
    dmi_store(SBCS, sbcs_value());
    check(u_memory.requests == responses, "a bad access reached the bus");

    // Accesses while busy
    u_memory.latency_min = 40;
    u_memory.latency_max = 40;
    dmi_store(SBCS, sbcs_value(.readonaddr(1)));
    dmi_store(SBADDRESS0, base);
    expect_dmi(SBCS, 32'h0060_0000, 32'h0020_0000, "sbbusy during a read");
    dmi_store(SBDATA0, 32'h5555_5555);
    dmi_store(SBADDRESS0, base + 8);
    dmi_load(SBDATA0, value);
    wait_sba(sbcs);
    check(sbcs[SB_BUSYERROR], "no sbbusyerror after accesses while busy");
    expect_dmi(SBADDRESS0, '1, base, "sbaddress0 written while busy");
    expect_dmi(SBDATA0, '1, 32'hCAFE_0001, "sbdata0 after the slow read");
    check(u_memory.peek(base) == 32'hCAFE_0001, "a write went out while busy");
    dmi_store(SBCS, sbcs_value());
    expect_dmi(SBCS, 32'h0040_7000, 32'h0, "sbbusyerror cleared");
    u_memory.latency_min = 1;
    u_memory.latency_max = 8;
    end_test();
  endtask

  task automatic test_ndmreset();
    logic [31:0] value;
    logic [2:0] sberror;
    int entries[CLUSTERS];
    bit ok;
    bit error;
    begin_test("ndmreset pulse");
    foreach (entries[c]) entries[c] = u_harts.reset_entries[c];
    dmi_store(DATA0, 32'h0123_4567);
    halt(2);
    dmi_store(DMCONTROL, control(0, .haltreq(1), .ndm(1)));
    tb_ndmreset = 1'b1;
    expect_dmi(DMCONTROL, 32'h0000_0003, 32'h0000_0003, "ndmreset reads back");
    expect_dmi(DMSTATUS, 32'h000C_3F00, 32'h000C_3000, "hart 0 unavailable in ndmreset");
    wait_cycles(4 + 2 * LATENCY);
    foreach (entries[c]) begin
      check(u_harts.in_reset[c], $sformatf("cluster %0d not in reset", c));
    end

    // The rest of the block keeps working
    sba_write(32'h8000_0100, 32'hABCD_0000, sberror);
    sba_read(32'h8000_0100, value, sberror);
    check(sberror == 0 && value == 32'hABCD_0000, "system bus access during ndmreset");
    apb_transfer(1'b0, APB_BOOT_ADDR, '0, 4'h0, value, error);
    check(!error && value == BOOT, "BOOT_ADDR lost in ndmreset");
    expect_dmi(DATA0, '1, 32'h0123_4567, "data0 lost in ndmreset");

    dmi_store(DMCONTROL, control(0, .haltreq(1)));
    tb_ndmreset = 1'b0;
    poll_status(HALTED, 1'b1, "hart 0 halted out of ndmreset", ok);
    foreach (entries[c]) begin
      check(u_harts.reset_entries[c] == entries[c] + 1, $sformatf(
            "cluster %0d reset %0d times", c, u_harts.reset_entries[c] - entries[c]));
    end
    dmi_store(DMCONTROL, control(0));
    read_register(0, REG_DPC, value);
    check(value == BOOT, $sformatf("hart 0 halted at 0x%08x after ndmreset", value));
    check(!model_halted(2), "hart 2 still halted after ndmreset");
    dmi_store(DMCONTROL, control(0, .ackhavereset(1)));
    expect_dmi(DMSTATUS, 32'h000C_0000, 32'h0, "havereset of hart 0 acknowledged");
    select(2);
    expect_dmi(DMSTATUS, 32'h000C_0F00, 32'h000C_0C00, "hart 2 running with havereset");
    dmi_store(DMCONTROL, control(2, .ackhavereset(1)));
    resume(0);
    end_test();
  endtask

  task automatic test_unavailable();
    logic [31:0] value;
    logic [2:0] cmderr;
    bit ok;
    int c;
    int h;
    begin_test("stopped cluster");
    c = CLUSTERS - 1;
    h = c * CORES;
    halt(h + 1);

    // A command cut off by the stop
    select(h + 1);
    u_harts.done_delay = 30;
    dmi_store(COMMAND, access_register(1'b0, REG_GPR + 4));
    u_harts.stop[c] = 1'b1;
    wait_command(cmderr);
    check(cmderr == CMDERR_HALT_RESUME, $sformatf(
          "command cut off by the stop gave cmderr %0d", cmderr));
    dmi_store(ABSTRACTCS, 32'h0000_0700);
    u_harts.done_delay = 0;

    for (int core = 0; core < CORES; core++) begin
      select(h + core);
      expect_dmi(DMSTATUS, 32'h000C_3F00, 32'h000C_3000, $sformatf("hart %0d unavailable", h + core
                 ));
    end
    select(h);
    expect_command_error(access_register(1'b0, REG_GPR + 1), CMDERR_HALT_RESUME,
                         "a command to an unavailable hart");
    dmi_store(DMCONTROL, control(h, .resumereq(1)));
    wait_cycles(8);
    expect_dmi(DMSTATUS, 32'h0003_0000, 32'h0, "resumeack of an unavailable hart");

    // A halt request waits for the cluster and halts at the boot address
    dmi_store(DMCONTROL, control(h, .haltreq(1)));
    wait_cycles(10);
    expect_dmi(DMSTATUS, 32'h0000_3300, 32'h0000_3000, "still unavailable with a halt request");
    u_harts.stop[c] = 1'b0;
    poll_status(HALTED, 1'b1, "halt after the restart", ok);
    dmi_store(DMCONTROL, control(h));
    read_register(h, REG_DPC, value);
    check(value == BOOT, $sformatf("hart %0d halted at 0x%08x after the restart", h, value));
    resume(h);
    select(h + 1);
    expect_dmi(DMSTATUS, 32'h0000_0F00, 32'h0000_0C00,
               "the other hart runs again after the restart");
    end_test();
  endtask

  task automatic test_dmactive();
    logic [31:0] value;
    logic [31:0] sbcs;
    int responses;
    begin_test("dmactive cleared in mid-operation");
    halt(3);
    dmi_store(DMCONTROL, control(3, .haltreq(1)));
    dmi_store(DATA0, 32'h9999_0000);
    dmi_store(SBCS, sbcs_value(.readonaddr(1), .autoincrement(1)));
    u_memory.latency_min = 60;
    u_memory.latency_max = 60;
    responses = u_memory.responses;
    dmi_store(SBADDRESS0, 32'h1C00_0200);
    dmi_store(DMCONTROL, 32'h0);
    expect_dmi(DMCONTROL, '1, 32'h0, "dmcontrol while inactive");
    check(halt_req == '0, "halt requests kept while inactive");
    dmi_store(DATA0, 32'h1234_5678);
    dmi_store(DMCONTROL, 32'h1);
    expect_dmi(DATA0, '1, 32'h0, "data0 after dmactive");
    expect_dmi(SBCS, 32'h0061_F000, 32'h0020_0000, "sbbusy kept across dmactive");
    wait_sba(sbcs);
    check(u_memory.responses == responses + 1, "the read did not complete");
    expect_dmi(SBCS, '1, 32'h2004_0404, "sbcs after the dropped read");
    expect_dmi(SBDATA0, '1, 32'h0, "sbdata0 after the dropped read");
    expect_dmi(SBADDRESS0, '1, 32'h0, "sbaddress0 after the dropped read");
    u_memory.latency_min = 1;
    u_memory.latency_max = 8;
    check(model_halted(3), "hart 3 left halt");
    resume(3);
    end_test();
  endtask

  task automatic test_block_reset();
    logic [31:0] value;
    logic [2:0] sberror;
    bit error;
    begin_test("block reset in mid-traffic");
    halt(0);
    select(0);
    u_harts.done_delay   = 12;
    u_memory.latency_min = 50;
    u_memory.latency_max = 50;
    dmi_store(SBCS, sbcs_value(.readonaddr(1)));
    dmi_store(SBADDRESS0, 32'h1C00_0300);
    dmi_store(COMMAND, access_register(1'b1, REG_GPR + 9));

    // The reset lands while the next DMI read waits, which then completes
    // in the first cycle after the reset
    fork
      apb_transfer(1'b0, APB_DMI + 12'(4 * DMCONTROL), '0, 4'h0, value, error);
      begin
        @(posedge clk);
        rst_n <= 1'b0;
        repeat (16) @(posedge clk);
        check(!pready, "PREADY high during the block reset");
        rst_n <= 1'b1;
      end
    join
    check(!error && value == 32'h0, $sformatf("DMI read across the reset gave 0x%08x", value));
    u_harts.done_delay   = 0;
    u_memory.latency_min = 1;
    u_memory.latency_max = 8;

    // Accesses straight after the reset
    dmi_store(DMCONTROL, control(0));
    expect_dmi(SBCS, '1, 32'h2004_0404, "sbcs after the block reset");
    expect_dmi(ABSTRACTCS, '1, 32'h0000_0001, "abstractcs after the block reset");
    expect_dmi(DMSTATUS, 32'h000F_0F00, 32'h000C_0C00, "hart 0 after the block reset");
    sba_write(32'h1C00_0304, 32'h0BAD_F00D, sberror);
    sba_read(32'h1C00_0304, value, sberror);
    check(sberror == 0 && value == 32'h0BAD_F00D, "system bus access after the block reset");
    end_test();
  endtask

  // Random operations against shadow copies of hart registers and memory
  task automatic test_random(int operations);
    logic [31:0] gpr_shadow[HARTS][32];
    logic [31:0] memory_shadow[logic [31:0]];
    logic [31:0] value;
    logic [31:0] data;
    logic [31:0] addr;
    logic [2:0] error;
    bit halted_now[HARTS];
    int h;
    int r;
    begin_test("random operations");
    for (int g = 0; g < HARTS; g++) begin
      halted_now[g] = model_halted(g);
      for (int i = 0; i < 32; i++) gpr_shadow[g][i] = u_harts.gpr[g][i];
    end
    for (int op = 0; op < operations; op++) begin
      u_harts.done_delay = $urandom_range(3, 0);
      u_memory.ready_percent = $urandom_range(100, 30);
      u_memory.latency_max = $urandom_range(30, 1);
      h = $urandom_range(HARTS - 1, 0);
      r = $urandom_range(31, 0);
      select(h);
      case ($urandom_range(
          6, 0
      ))
        0: begin
          if (!halted_now[h]) halt(h);
          halted_now[h] = 1'b1;
        end
        1: begin
          if (halted_now[h]) resume(h);
          halted_now[h] = 1'b0;
        end
        2, 3: begin
          data = $urandom;
          if (halted_now[h]) begin
            write_register(h, REG_GPR + 16'(r), data);
            if (r != 0) gpr_shadow[h][r] = data;
          end else begin
            expect_command_error(access_register(1'b1, REG_GPR + 16'(r)), CMDERR_HALT_RESUME,
                                 "a random write to a running hart");
          end
          if (halted_now[h]) begin
            read_register(h, REG_GPR + 16'(r), value);
            check(value == gpr_shadow[h][r], $sformatf(
                  "hart %0d x%0d reads 0x%08x, expected 0x%08x", h, r, value, gpr_shadow[h][r]));
          end
        end
        4: begin
          addr = 32'h1C00_1000 + 32'(4 * $urandom_range(63, 0));
          if ($urandom_range(9, 0) == 0) addr = 32'h4000_0000 | addr;
          data = $urandom;
          sba_write(addr, data, error);
          check(error == ((addr[31:28] == 4'h4) ? 3'(SBERROR_ADDRESS) : 3'd0), $sformatf(
                "random write to 0x%08x gave sberror %0d", addr, error));
          if (error == 0) memory_shadow[addr] = data;
        end
        default: begin
          addr = 32'h1C00_1000 + 32'(4 * $urandom_range(63, 0));
          sba_read(addr, value, error);
          data = memory_shadow.exists(addr) ? memory_shadow[addr] : (addr ^ 32'h5A5A_0F0F);
          check(error == 0 && value == data, $sformatf(
                "random read of 0x%08x gave 0x%08x, expected 0x%08x", addr, value, data));
        end
      endcase
    end
    for (int g = 0; g < HARTS; g++) begin
      for (int i = 0; i < 32; i++) begin
        check(u_harts.gpr[g][i] == gpr_shadow[g][i], $sformatf(
              "hart %0d x%0d differs at the end", g, i));
      end
      if (halted_now[g]) begin
        select(g);
        resume(g);
      end
    end
    u_harts.done_delay = 0;
    u_memory.ready_percent = 100;
    u_memory.latency_max = 8;
    end_test();
  endtask

  initial begin
    int seed;
    bit error;
    logic [31:0] unused;
    passed = 0;
    failed = 0;
    checks = 0;
    tb_ndmreset = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_debug: %0d clusters of %0d cores, cluster latency %0d, seed %0d", CLUSTERS, CORES,
             LATENCY, seed);

    rst_n = 1'b0;
    repeat (20) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Harts with the top core of each cluster left without fetch enable
    for (int h = 0; h < HARTS; h++) fetch_mask[h] = (h % CORES) != CORES - 1;
    apb_transfer(1'b1, APB_BOOT_ADDR, BOOT, 4'hF, unused, error);
    apb_transfer(1'b1, APB_FETCH_EN, 32'(fetch_mask), 4'hF, unused, error);

    test_reset_values();
    test_halt_resume();
    test_registers();
    test_command_errors();
    test_step();
    test_system_bus();
    test_ndmreset();
    test_unavailable();
    test_dmactive();
    test_random(150);
    test_block_reset();

    begin_test("model protocol checks");
    check(u_harts.protocol_errors == 0, "hart protocol errors");
    check(u_memory.protocol_errors == 0, "system bus protocol errors");
    end_test();

    $display("tb_debug: %0d checks", checks);
    $display("tb_debug: %0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #(2 * 400000);
    $display("tb_debug: watchdog expired in %s", test_name);
    $display("tb_debug: %0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
