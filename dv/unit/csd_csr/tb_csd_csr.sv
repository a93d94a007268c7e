// csd_csr unit testbench: APB master, event sources and a register model

module tb_csd_csr
  import csd_pkg::*;
#(
    parameter bit HAS_MAP = 1'b1
);

  typedef enum int {
    ACC_RO,
    ACC_RW,
    ACC_W1C,
    ACC_RC
  } access_t;

  typedef struct {
    logic [11:0]     addr;
    string           name;
    access_t access;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   pipe_quiesce = 1'b1;
  logic                   presetn = 1'b0;
  logic                   reg_quiesce = 1'b1;

  logic        [    11:0] paddr;
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic        [    31:0] pwdata;
  logic        [     3:0] pstrb;
  logic        [     2:0] pprot;
  logic        [    31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   in_all_sof_valid;
  logic        [PSET_W-1:0] in_all_sof_pset;
  logic        [TS_W-1:0] in_csr_period;
  logic                   in_csr_period_valid;
  logic                   interest_csr_mask_on;
  csd_evt_t               unit_csr_evt         [EVT_SRC];
  csd_params_t            csr_all_params       [  PSETS];
  logic                   irq;

  reg_t                   regs                 [      $];
  logic        [    31:0] shadow               [int];
  int                     errors;
  longint                 cyc;

  // Actions applied in the access phase of the next APB transfer
  bit                     hook_sof;
  int                     hook_sof_pset;
  int                     hook_overrun_sources;
  bit                     hook_frame_done;
  bit                     hook_early;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cyc <= cyc + 1;
  end

  csd_csr #(
      .HAS_MAP(HAS_MAP)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .pipe_quiesce        (pipe_quiesce),
      .presetn             (presetn),
      .reg_quiesce         (reg_quiesce),
      .paddr               (paddr),
      .psel                (psel),
      .penable             (penable),
      .pwrite              (pwrite),
      .pwdata              (pwdata),
      .pstrb               (pstrb),
      .pprot               (pprot),
      .prdata              (prdata),
      .pready              (pready),
      .pslverr             (pslverr),
      .in_all_sof_valid    (in_all_sof_valid),
      .in_all_sof_pset     (in_all_sof_pset),
      .in_csr_period       (in_csr_period),
      .in_csr_period_valid (in_csr_period_valid),
      .interest_csr_mask_on(interest_csr_mask_on),
      .unit_csr_evt        (unit_csr_evt),
      .csr_all_params      (csr_all_params),
      .irq                 (irq)
  );

  task automatic fail(input string msg);
    errors++;
    if (errors <= 40) begin
      $display("ERROR @%0d: %s", cyc, msg);
    end
  endtask

  function automatic logic [31:0] ones(input int bits);
    return (bits >= 32) ? 32'hFFFF_FFFF : (32'd1 << bits) - 1;
  endfunction

  // Register table from the specification, field widths of this build
  task automatic add_reg(input logic [11:0] addr, input string name, input access_t access,
                         input logic [31:0] reset, input logic [31:0] mask);
    reg_t entry;
    entry.addr   = addr;
    entry.name   = name;
    entry.access = access;
    entry.reset  = reset;
    entry.mask   = mask;
    regs.push_back(entry);
  endtask

  task automatic build_table();
    add_reg(12'h000, "ID", ACC_RO, 32'h4353_0100, '0);
    add_reg(12'h004, "CTRL", ACC_RW, 0, HAS_MAP ? 32'h3 : 32'h1);
    add_reg(12'h008, "STATUS", ACC_RO, 0, '0);
    add_reg(12'h010, "FRAME_W", ACC_RW, W_MAX, ones($clog2(W_MAX + 1)));
    add_reg(12'h014, "FRAME_H", ACC_RW, H_MAX, ones($clog2(H_MAX + 1)));
    add_reg(12'h018, "OFFSET", ACC_RW, 0, ones(9));
    add_reg(12'h01C, "EYE_X", ACC_RW, 0, ones(16));
    add_reg(12'h020, "EYE_DIST", ACC_RW, 64, ones(16));
    add_reg(12'h024, "DMAX", ACC_RW, D_MAX, ones(8));
    add_reg(12'h028, "ALPHA", ACC_RW, 32'h0810, ones(16));
    add_reg(12'h02C, "TEX_THRESH", ACC_RW, 32, ones(10));
    add_reg(12'h030, "MASK_MIN", ACC_RW, 1, ones(16));
    add_reg(12'h034, "MASK_MAX", ACC_RW, 0, ones(16));
    add_reg(12'h038, "OUT_DELAY", ACC_RW, 151104, ones(24));
    add_reg(12'h03C, "MARGIN", ACC_RW, 32'h002D_0080, 32'h0FFF_0FFF);
    add_reg(12'h040, "PRIOR_BASE0_LO", ACC_RW, 0, 32'hFFFF_F000);
    add_reg(12'h044, "PRIOR_BASE0_HI", ACC_RW, 0, 32'hFF);
    add_reg(12'h048, "PRIOR_BASE1_LO", ACC_RW, 0, 32'hFFFF_F000);
    add_reg(12'h04C, "PRIOR_BASE1_HI", ACC_RW, 0, 32'hFF);
    add_reg(12'h050, "MAP_BASE0_LO", ACC_RW, 0, 32'hFFFF_F000);
    add_reg(12'h054, "MAP_BASE0_HI", ACC_RW, 0, 32'hFF);
    add_reg(12'h058, "MAP_BASE1_LO", ACC_RW, 0, 32'hFFFF_F000);
    add_reg(12'h05C, "MAP_BASE1_HI", ACC_RW, 0, 32'hFF);
    add_reg(12'h060, "LINE_PERIOD", ACC_RO, 0, '0);
    add_reg(12'h064, "OUT_DELAY_MAX", ACC_RO, 0, '0);
    add_reg(12'h068, "FRAME_COUNT", ACC_RO, 0, '0);
    add_reg(12'h080, "IRQ_STATUS", ACC_W1C, 0, 32'hF);
    add_reg(12'h084, "IRQ_ENABLE", ACC_RW, 0, 32'hF);
    add_reg(12'h0A0, "CNT_OVERRUN", ACC_RC, 0, 32'hFFFF);
    add_reg(12'h0A4, "CNT_LINE_ERR", ACC_RC, 0, 32'hFFFF);
    add_reg(12'h0A8, "CNT_LATE_PRIOR", ACC_RC, 0, 32'hFFFF);
    add_reg(12'h0AC, "CNT_LATE_LINE", ACC_RC, 0, 32'hFFFF);
    add_reg(12'h0B0, "CNT_DRAM_ERR", ACC_RC, 0, 32'hFFFF);
    add_reg(12'h0C0, "STAT_G_SEARCH", ACC_RO, 0, '0);
    add_reg(12'h0C4, "STAT_G_KEEP", ACC_RO, 0, '0);
    add_reg(12'h0C8, "STAT_G_REJECT", ACC_RO, 0, '0);
    add_reg(12'h0CC, "STAT_L_SEARCH", ACC_RO, 0, '0);
    add_reg(12'h0D0, "STAT_L_KEEP", ACC_RO, 0, '0);
    add_reg(12'h0D4, "STAT_L_REJECT", ACC_RO, 0, '0);
    add_reg(12'h0D8, "STAT_TEXTURED", ACC_RO, 0, '0);
  endtask

  function automatic bit mapped(input logic [11:0] addr);
    foreach (regs[i]) begin
      if (regs[i].addr == addr) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [11:0] addr_of(input string name);
    foreach (regs[i]) begin
      if (regs[i].name == name) begin
        return regs[i].addr;
      end
    end
    $fatal(1, "no register %s", name);
    return '0;
  endfunction

  // Event sources
  task automatic clear_events();
    for (int source = 0; source < EVT_SRC; source++) begin
      unit_csr_evt[source] = '0;
    end
  endtask

  task automatic apply_hooks();
    if (hook_sof) begin
      in_all_sof_valid = 1'b1;
      in_all_sof_pset = PSET_W'(hook_sof_pset);
    end
    for (int source = 0; source < hook_overrun_sources; source++) begin
      unit_csr_evt[source].overrun = 1'b1;
    end
    if (hook_frame_done) begin
      unit_csr_evt[EVT_OUT].frame_done = 1'b1;
    end
  endtask

  task automatic end_hooks();
    if (hook_sof) begin
      in_all_sof_valid = 1'b0;
    end
    if (hook_overrun_sources != 0 || hook_frame_done) begin
      clear_events();
    end
    hook_sof = 1'b0;
    hook_overrun_sources = 0;
    hook_frame_done = 1'b0;
    hook_early = 1'b0;
  endtask

  // APB master, inputs change at the falling edge
  task automatic apb_access(input logic [11:0] addr, input bit write, input logic [31:0] wdata,
                            input logic [3:0] strb, output logic [31:0] rdata, output logic slverr,
                            input bit sync = 1'b1);
    if (sync) begin
      @(negedge clk);
    end
    // Early hooks fire two cycles ahead of the access phase, so that they
    // reach the counters and the interrupt status in the access cycle itself
    if (hook_early) begin
      apply_hooks();
      @(negedge clk);
      clear_events();
    end
    paddr = addr;
    pwrite = write;
    pwdata = wdata;
    pstrb = write ? strb : 4'h0;
    pprot = 3'b010;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    if (!hook_early) begin
      apply_hooks();
    end
    @(posedge clk);
    if (!pready) begin
      fail($sformatf("pready low in the access phase at %03h", addr));
    end
    rdata  = prdata;
    slverr = pslverr;
    @(negedge clk);
    end_hooks();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input bit expect_err = 1'b0);
    logic [31:0] rdata;
    logic        slverr;
    apb_access(addr, 1'b1, data, strb, rdata, slverr);
    if (slverr != expect_err) begin
      fail($sformatf("write %03h pslverr %0d, expected %0d", addr, slverr, expect_err));
    end
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data,
                          input bit expect_err = 1'b0);
    logic slverr;
    apb_access(addr, 1'b0, '0, 4'h0, data, slverr);
    if (slverr != expect_err) begin
      fail($sformatf("read %03h pslverr %0d, expected %0d", addr, slverr, expect_err));
    end
  endtask

  task automatic expect_read(input string name, input logic [31:0] value);
    logic [31:0] data;
    apb_read(addr_of(name), data);
    if (data !== value) begin
      fail($sformatf("%s read %08h, expected %08h", name, data, value));
    end
  endtask

  task automatic sof(input int slot);
    @(negedge clk);
    in_all_sof_valid = 1'b1;
    in_all_sof_pset = PSET_W'(slot);
    @(negedge clk);
    in_all_sof_valid = 1'b0;
  endtask

  // A new line period from csd_in
  task automatic measure(input logic [TS_W-1:0] period);
    @(negedge clk);
    in_csr_period = period;
    in_csr_period_valid = 1'b1;
    @(negedge clk);
    in_csr_period_valid = 1'b0;
  endtask

  task automatic pulse_events(input csd_evt_t evt[EVT_SRC]);
    @(negedge clk);
    for (int source = 0; source < EVT_SRC; source++) begin
      unit_csr_evt[source] = evt[source];
    end
    @(negedge clk);
    clear_events();
  endtask

  // Expected parameter set from register values
  function automatic csd_params_t expect_params(input logic [31:0] value[int]);
    csd_params_t p;
    p.width = XW'(value[12'h010]);
    p.height = LINE_W'(value[12'h014]);
    p.offset = OFFSET_W'(value[12'h018]);
    p.eye_x = EYEPOS_W'(value[12'h01C]);
    p.eye_dist = EYEPOS_W'(value[12'h020]);
    p.dmax = D_W'(value[12'h024]);
    p.alpha_g = value[12'h028][7:0];
    p.alpha_l = value[12'h028][15:8];
    p.margin_g = value[12'h03C][11:0];
    p.margin_l = value[12'h03C][27:16];
    p.tex_thresh = INT_W'(value[12'h02C]);
    p.mask_min = CNT_W'(value[12'h030]);
    p.mask_max = CNT_W'(value[12'h034]);
    p.out_delay = DLY_W'(value[12'h038]);
    p.prior_en = value[12'h004][0];
    p.map_en = HAS_MAP && value[12'h004][1];
    p.prior_base0 = {value[12'h044][7:0], value[12'h040]};
    p.prior_base1 = {value[12'h04C][7:0], value[12'h048]};
    p.map_base0 = {value[12'h054][7:0], value[12'h050]};
    p.map_base1 = {value[12'h05C][7:0], value[12'h058]};
    return p;
  endfunction

  task automatic reset_values(output logic [31:0] value[int]);
    value.delete();
    foreach (regs[i]) begin
      value[regs[i].addr] = regs[i].reset;
    end
  endtask

  task automatic check_params(input int set, input csd_params_t want, input string what);
    if (csr_all_params[set] !== want) begin
      fail($sformatf("%s: parameter set %0d %h, expected %h", what, set, csr_all_params[set], want
           ));
    end
  endtask

  task automatic read_all(output logic [31:0] value[int]);
    logic [31:0] data;
    value.delete();
    foreach (regs[i]) begin
      apb_read(regs[i].addr, data);
      value[regs[i].addr] = data;
    end
  endtask

  // presetn as the reset synchronizer gives it: quiesce 4 cycles ahead
  task automatic register_reset(input int cycles);
    @(negedge clk);
    reg_quiesce = 1'b1;
    repeat (4) @(negedge clk);
    presetn = 1'b0;
    repeat (cycles) @(negedge clk);
    presetn = 1'b1;
    reg_quiesce = 1'b0;
  endtask

  task automatic pipeline_reset(input int cycles);
    @(negedge clk);
    pipe_quiesce = 1'b1;
    repeat (4) @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    pipe_quiesce = 1'b0;
  endtask

  initial begin
    logic [31:0] data;
    logic [31:0] snap_before[int];
    logic [31:0] snap_after[int];
    logic [31:0] value[int];
    logic [31:0] unmapped[$];
    csd_params_t reset_set;
    csd_params_t set_a;
    csd_params_t set_b;
    csd_evt_t    evt[EVT_SRC];

    build_table();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    in_all_sof_valid = 1'b0;
    in_all_sof_pset = '0;
    in_csr_period = '0;
    in_csr_period_valid = 1'b0;
    interest_csr_mask_on = 1'b0;
    hook_sof = 1'b0;
    hook_overrun_sources = 0;
    hook_frame_done = 1'b0;
    hook_early = 1'b0;
    clear_events();
    cyc = 0;
    repeat (6) @(negedge clk);
    rst_n = 1'b1;
    pipe_quiesce = 1'b0;
    presetn = 1'b1;
    reg_quiesce = 1'b0;

    // Reset values, and the sets reset to them
    foreach (regs[i]) begin
      expect_read(regs[i].name, regs[i].reset);
    end
    reset_values(value);
    reset_set = expect_params(value);
    check_params(0, reset_set, "after reset");
    check_params(1, reset_set, "after reset");

    // Access types
    foreach (regs[i]) begin
      logic [31:0] want;
      apb_write(regs[i].addr, 32'hFFFF_FFFF);
      apb_read(regs[i].addr, data);
      case (regs[i].access)
        ACC_RW:  want = 32'hFFFF_FFFF & regs[i].mask;
        ACC_RO:  want = regs[i].reset;
        default: want = 0;
      endcase
      if (regs[i].name == "STATUS" || regs[i].name == "OUT_DELAY_MAX") begin
        // Depends on OUT_DELAY, checked below
        continue;
      end
      if (data !== want) begin
        fail($sformatf("%s after writing ones: %08h, expected %08h", regs[i].name, data, want));
      end
      apb_write(regs[i].addr, 32'h0);
      apb_read(regs[i].addr, data);
      want = (regs[i].access == ACC_RO) ? regs[i].reset : 0;
      if (data !== want) begin
        fail($sformatf("%s after writing zero: %08h, expected %08h", regs[i].name, data, want));
      end
    end

    // Byte strobes on a RW register
    apb_write(addr_of("OUT_DELAY"), 32'h0012_3456);
    apb_write(addr_of("OUT_DELAY"), 32'h00AB_CDEF, 4'b0010);
    expect_read("OUT_DELAY", 32'h0012_CD56);
    apb_write(addr_of("OUT_DELAY"), 32'h0077_0000, 4'b0100);
    expect_read("OUT_DELAY", 32'h0077_CD56);

    // Unmapped and misaligned addresses: 0 with pslverr, writes ignored
    for (int addr = 0; addr < 12'h100; addr += 4) begin
      if (!mapped(12'(addr))) begin
        unmapped.push_back(addr);
      end
    end
    unmapped.push_back(32'h100);
    unmapped.push_back(32'h7F0);
    unmapped.push_back(32'hFFC);
    unmapped.push_back(32'h011);
    unmapped.push_back(32'h086);
    read_all(snap_before);
    foreach (unmapped[i]) begin
      apb_read(12'(unmapped[i]), data, 1'b1);
      if (data !== 0) begin
        fail($sformatf("unmapped %03h read %08h", unmapped[i], data));
      end
      apb_write(12'(unmapped[i]), 32'hFFFF_FFFF, 4'hF, 1'b1);
    end
    read_all(snap_after);
    foreach (snap_before[addr]) begin
      if (snap_before[addr] !== snap_after[addr]) begin
        fail($sformatf("register %03h changed by an unmapped write", addr));
      end
    end

    // Restore reset values and program a distinct set
    register_reset(10);
    reset_values(value);
    value[12'h004] = 32'h1;
    value[12'h010] = 32'd192;
    value[12'h014] = 32'd96;
    value[12'h018] = 32'h1F6;
    value[12'h01C] = 32'hFF80;
    value[12'h020] = 32'd100;
    value[12'h024] = 32'd40;
    value[12'h028] = 32'h0A05;
    value[12'h02C] = 32'd77;
    value[12'h030] = 32'd3;
    value[12'h034] = 32'd900;
    value[12'h038] = 32'd150000;
    value[12'h040] = 32'h1234_5000;
    value[12'h044] = 32'h0000_00AB;
    value[12'h048] = 32'h8000_0000;
    value[12'h04C] = 32'h0000_0001;
    value[12'h050] = 32'hFFFF_F000;
    value[12'h054] = 32'h0000_00FF;
    value[12'h058] = 32'h0000_1000;
    value[12'h05C] = 32'h0000_0000;
    foreach (value[addr]) begin
      if (addr >= 12'h004 && addr <= 12'h05C) begin
        apb_write(12'(addr), value[addr]);
      end
    end
    set_a = expect_params(value);
    check_params(0, reset_set, "registers written, no sof yet");
    sof(1'b0);
    check_params(0, set_a, "sof 0");
    check_params(1, reset_set, "sof 0, other set");
    expect_read("FRAME_COUNT", 1);

    // A write in the copy cycle takes effect at the next frame
    hook_sof = 1'b1;
    hook_sof_pset = 1;
    apb_write(addr_of("FRAME_W"), 32'd64);
    check_params(1, set_a, "write in the copy cycle");
    value[12'h010] = 32'd64;
    set_b = expect_params(value);
    sof(1'b0);
    check_params(0, set_b, "frame after the write");
    check_params(1, set_a, "frame after the write, other set");
    expect_read("FRAME_COUNT", 3);

    // presetn alone in mid-traffic: the sets are kept, a sof while the
    // register side is quiescing or in reset repeats the previous set, and
    // the next sof takes the reset values. FRAME_H is written first so that
    // the registers differ from both sets.
    apb_write(addr_of("FRAME_H"), 32'd80);
    fork
      register_reset(12);
      begin
        repeat (2) @(negedge clk);
        check_params(0, set_b, "presetn quiesce");
        sof(1'b1);
        check_params(1, set_b, "sof in the quiesce window");
        repeat (3) @(negedge clk);
        if (presetn) begin
          fail("presetn not yet asserted");
        end
        sof(1'b0);
        pulse_events('{default: '{overrun: 1'b1, default: 1'b0}});
      end
    join
    check_params(0, set_b, "presetn, set 0");
    check_params(1, set_b, "presetn, sof repeated the previous set");
    // The first cycle after release already takes an access
    begin
      logic slverr;
      apb_access(addr_of("FRAME_W"), 1'b0, '0, 4'h0, data, slverr, 1'b0);
      if (data != W_MAX || slverr) begin
        fail($sformatf("first access after presetn: %08h slverr %0d", data, slverr));
      end
    end
    foreach (regs[i]) begin
      expect_read(regs[i].name, regs[i].reset);
    end
    sof(1'b0);
    check_params(0, reset_set, "first sof after presetn");
    check_params(1, set_b, "first sof after presetn, other set");
    expect_read("FRAME_COUNT", 1);

    // rst_n alone resets the sets and the frame count, registers stay
    apb_write(addr_of("FRAME_H"), 32'd48);
    pipeline_reset(10);
    check_params(0, reset_set, "rst_n, set 0");
    check_params(1, reset_set, "rst_n, set 1");
    expect_read("FRAME_H", 48);
    expect_read("FRAME_COUNT", 0);
    apb_write(addr_of("FRAME_H"), H_MAX);

    // Counters: every source counts, two in one cycle count two
    evt = '{default: '0};
    evt[EVT_IN].line_err = 1'b1;
    evt[EVT_TSTORE].line_err = 1'b1;
    evt[EVT_LBUF].overrun = 1'b1;
    evt[EVT_OUT].late_line = 1'b1;
    evt[EVT_GMATCH].late_prior = 1'b1;
    evt[EVT_LMATCH].late_prior = 1'b1;
    evt[EVT_DENSE].late_prior = 1'b1;
    evt[EVT_TSTORE].dram_err = 1'b1;
    pulse_events(evt);
    pulse_events(evt);
    repeat (4) @(negedge clk);
    expect_read("CNT_LINE_ERR", 4);
    expect_read("CNT_OVERRUN", 2);
    expect_read("CNT_LATE_LINE", 2);
    expect_read("CNT_LATE_PRIOR", 6);
    expect_read("CNT_DRAM_ERR", 2);

    // Saturation at 0xFFFF with all sources every cycle
    @(negedge clk);
    for (int source = 0; source < EVT_SRC; source++) begin
      unit_csr_evt[source].overrun = 1'b1;
    end
    repeat (7400) @(negedge clk);
    clear_events();
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 32'hFFFF);
    pulse_events('{default: '{overrun: 1'b1, default: 1'b0}});
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 32'hFFFF);

    // Clear against events
    apb_write(addr_of("CNT_OVERRUN"), 32'h0);
    expect_read("CNT_OVERRUN", 0);
    hook_overrun_sources = 1;
    apb_write(addr_of("CNT_OVERRUN"), 32'h0);
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 1);
    hook_overrun_sources = 2;
    apb_write(addr_of("CNT_OVERRUN"), 32'h0, 4'h0);
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 2);
    hook_overrun_sources = 3;
    hook_early = 1'b1;
    apb_write(addr_of("CNT_OVERRUN"), 32'h0);
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 3);
    pulse_events('{default: '{overrun: 1'b1, default: 1'b0}});
    repeat (6) @(negedge clk);
    apb_write(addr_of("CNT_OVERRUN"), 32'h0);
    repeat (4) @(negedge clk);
    expect_read("CNT_OVERRUN", 0);

    // Interrupt status: set, enable, W1C, event wins over the clear
    expect_read("IRQ_STATUS", 32'h2);
    apb_write(addr_of("IRQ_STATUS"), 32'hF);
    expect_read("IRQ_STATUS", 0);
    if (irq) begin
      fail("irq with nothing enabled");
    end
    evt = '{default: '0};
    evt[EVT_OUT].frame_done = 1'b1;
    pulse_events(evt);
    repeat (4) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h1);
    if (irq) begin
      fail("irq with nothing enabled");
    end
    apb_write(addr_of("IRQ_ENABLE"), 32'h1);
    repeat (2) @(negedge clk);
    if (!irq) begin
      fail("irq low with FRAME_DONE enabled and set");
    end
    hook_frame_done = 1'b1;
    apb_write(addr_of("IRQ_STATUS"), 32'h1);
    repeat (4) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h1);
    apb_write(addr_of("IRQ_STATUS"), 32'h1);
    repeat (2) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h0);
    hook_frame_done = 1'b1;
    hook_early = 1'b1;
    apb_write(addr_of("IRQ_STATUS"), 32'h1);
    repeat (4) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h1);
    apb_write(addr_of("IRQ_STATUS"), 32'h1);
    repeat (2) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h0);
    if (irq) begin
      fail("irq high after W1C");
    end
    evt = '{default: '0};
    evt[EVT_TSTORE].map_done = 1'b1;
    evt[EVT_PATH].late_prior = 1'b1;
    pulse_events(evt);
    repeat (4) @(negedge clk);
    expect_read("IRQ_STATUS", 32'h6);
    apb_write(addr_of("IRQ_STATUS"), 32'h2, 4'h0);
    expect_read("IRQ_STATUS", 32'h6);
    apb_write(addr_of("IRQ_STATUS"), 32'h2);
    expect_read("IRQ_STATUS", 32'h4);
    apb_write(addr_of("IRQ_STATUS"), 32'hF);
    apb_write(addr_of("IRQ_ENABLE"), 32'h0);

    // Line period, delay limit and DELAY_OVER (W from the register)
    measure(3148);
    repeat (8) @(negedge clk);
    expect_read("LINE_PERIOD", 3148);
    expect_read("OUT_DELAY_MAX", 50 * 3148 - W_MAX - 64);
    expect_read("STATUS", 0);
    expect_read("IRQ_STATUS", 0);
    measure(3000);
    repeat (8) @(negedge clk);
    expect_read("OUT_DELAY_MAX", 50 * 3000 - W_MAX - 64);
    expect_read("STATUS", 1);
    expect_read("IRQ_STATUS", 32'h8);
    apb_write(addr_of("IRQ_STATUS"), 32'h8);
    repeat (8) @(negedge clk);
    expect_read("IRQ_STATUS", 0);
    apb_write(addr_of("FRAME_W"), 32'd32);
    apb_write(addr_of("OUT_DELAY"), 32'd140000);
    repeat (8) @(negedge clk);
    expect_read("OUT_DELAY_MAX", 50 * 3000 - 32 - 64);
    expect_read("STATUS", 0);
    measure(1);
    repeat (8) @(negedge clk);
    expect_read("OUT_DELAY_MAX", 0);
    measure(32'd100_000_000);
    repeat (8) @(negedge clk);
    expect_read("OUT_DELAY_MAX", 32'hFFFF_FFFF);
    measure(0);
    repeat (8) @(negedge clk);
    expect_read("OUT_DELAY_MAX", 0);
    expect_read("STATUS", 0);
    interest_csr_mask_on = 1'b1;
    expect_read("STATUS", 2);
    interest_csr_mask_on = 1'b0;
    apb_write(addr_of("FRAME_W"), W_MAX);
    apb_write(addr_of("OUT_DELAY"), 151104);

    // Measured values through rst_n alone and presetn alone
    // A period is taken only with its valid, and not while the pipeline
    // quiesces. At P 3000 the reset OUT_DELAY is above the limit.
    in_csr_period = 2000;
    repeat (8) @(negedge clk);
    expect_read("LINE_PERIOD", 0);
    measure(3000);
    repeat (8) @(negedge clk);
    expect_read("LINE_PERIOD", 3000);
    expect_read("STATUS", 1);
    apb_write(addr_of("IRQ_STATUS"), 32'hF);
    sof(1'b0);
    interest_csr_mask_on = 1'b1;
    expect_read("STATUS", 3);
    expect_read("FRAME_COUNT", 1);
    fork
      pipeline_reset(10);
      begin
        repeat (2) @(negedge clk);
        measure(2000);
        sof(1'b1);
      end
    join
    interest_csr_mask_on = 1'b0;
    in_csr_period = '0;
    repeat (8) @(negedge clk);
    expect_read("LINE_PERIOD", 3000);
    expect_read("OUT_DELAY_MAX", 50 * 3000 - W_MAX - 64);
    expect_read("STATUS", 1);
    expect_read("FRAME_COUNT", 0);
    expect_read("IRQ_STATUS", 0);
    sof(1'b0);
    interest_csr_mask_on = 1'b1;
    expect_read("STATUS", 3);
    expect_read("FRAME_COUNT", 1);
    register_reset(10);
    repeat (8) @(negedge clk);
    foreach (regs[i]) begin
      expect_read(regs[i].name, regs[i].reset);
    end
    measure(3148);
    repeat (8) @(negedge clk);
    expect_read("LINE_PERIOD", 3148);
    expect_read("OUT_DELAY_MAX", 50 * 3148 - W_MAX - 64);
    expect_read("STATUS", 0);
    sof(1'b1);
    expect_read("STATUS", 2);
    expect_read("FRAME_COUNT", 1);
    interest_csr_mask_on = 1'b0;
    measure(3000);
    repeat (8) @(negedge clk);
    expect_read("STATUS", 1);
    expect_read("IRQ_STATUS", 32'h8);
    apb_write(addr_of("IRQ_STATUS"), 32'hF);
    measure(0);
    pipeline_reset(10);
    repeat (8) @(negedge clk);
    expect_read("STATUS", 0);
    expect_read("FRAME_COUNT", 0);

    // Statistics per parameter set slot, latched at the start of frame n + 2
    sof(1'b0);
    evt = '{default: '0};
    for (int source = 0; source < EVT_SRC; source++) begin
      evt[source].g_search = 1'b1;
      evt[source].frame = 1'b0;
      evt[source].pset = PSET_W'(0);
    end
    evt[EVT_GMATCH].g_keep = 1'b1;
    evt[EVT_LMATCH].l_search = 1'b1;
    evt[EVT_INTEREST].textured = 1'b1;
    pulse_events(evt);
    pulse_events(evt);
    sof(1'b1);
    evt = '{default: '0};
    evt[EVT_GMATCH].frame = 1'b1;
    evt[EVT_GMATCH].pset = PSET_W'(1);
    evt[EVT_GMATCH].g_reject = 1'b1;
    evt[EVT_LMATCH].frame = 1'b1;
    evt[EVT_LMATCH].pset = PSET_W'(1);
    evt[EVT_LMATCH].l_keep = 1'b1;
    evt[EVT_LMATCH].l_reject = 1'b1;
    pulse_events(evt);
    evt = '{default: '0};
    evt[EVT_LMATCH].frame = 1'b0;
    evt[EVT_LMATCH].pset = PSET_W'(0);
    evt[EVT_LMATCH].l_search = 1'b1;
    pulse_events(evt);
    repeat (4) @(negedge clk);
    expect_read("STAT_G_SEARCH", 0);
    sof(1'b0);
    repeat (4) @(negedge clk);
    // g_search from every source, twice
    expect_read("STAT_G_SEARCH", 32'(2 * EVT_SRC));
    expect_read("STAT_G_KEEP", 2);
    expect_read("STAT_G_REJECT", 0);
    expect_read("STAT_L_SEARCH", 3);
    expect_read("STAT_L_KEEP", 0);
    expect_read("STAT_TEXTURED", 2);
    sof(1'b1);
    repeat (4) @(negedge clk);
    expect_read("STAT_G_SEARCH", 0);
    expect_read("STAT_G_REJECT", 1);
    expect_read("STAT_L_KEEP", 1);
    expect_read("STAT_L_REJECT", 1);
    expect_read("STAT_L_SEARCH", 0);
    sof(1'b0);
    repeat (4) @(negedge clk);
    expect_read("STAT_G_SEARCH", 0);
    expect_read("STAT_TEXTURED", 0);
    expect_read("FRAME_COUNT", 5);

    // Statistics past 16 bits: a full-size frame has 172,800 local blocks.
    // Nine sources search every cycle until STAT_G_SEARCH saturates, and one
    // source counts 120,000 l_search events, which must not wrap.
    sof(1'b1);
    @(negedge clk);
    for (int source = 0; source < EVT_SRC; source++) begin
      unit_csr_evt[source] = '0;
      unit_csr_evt[source].frame = 1'b1;
      unit_csr_evt[source].pset = PSET_W'(1);
      unit_csr_evt[source].g_search = 1'b1;
    end
    unit_csr_evt[EVT_LMATCH].l_search = 1'b1;
    repeat (120000) @(negedge clk);
    clear_events();
    sof(1'b0);
    sof(1'b1);
    repeat (4) @(negedge clk);
    expect_read("STAT_G_SEARCH", 32'hF_FFFF);
    expect_read("STAT_L_SEARCH", 120000);

    if (errors == 0) begin
      $display("PASS tb_csd_csr");
    end else begin
      $display("FAIL tb_csd_csr (%0d errors)", errors);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    #600000;
    $display("FAIL tb_csd_csr (watchdog)");
    $finish;
  end

endmodule
