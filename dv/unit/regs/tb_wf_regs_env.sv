// One register block with its reference model, APB requester and error and event stimulus
module tb_wf_regs_env
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF,
    parameter int unsigned SEED = 1
) (
    output bit done,
    output int passed,
    output int failed
);

  localparam int unsigned NUM_ERR_SRC = 22;
  localparam int unsigned COUNT_MAX = 16'hFFFF;
  localparam string NAME = (VARIANT == VAR_MD) ? "md" : "sf";

  // Keys into the register header, see tb_wf_regs_hdr.cpp
  localparam int HDR_ID = 0;
  localparam int HDR_ID_IDENT_SHIFT = 1;
  localparam int HDR_ID_IDENT_MASK = 2;
  localparam int HDR_ID_IDENT_VALUE = 3;
  localparam int HDR_ID_VARIANT_SHIFT = 4;
  localparam int HDR_ID_VARIANT_MASK = 5;
  localparam int HDR_ID_SLICE_SHIFT = 6;
  localparam int HDR_ID_SLICE_MASK = 7;
  localparam int HDR_ID_VARIANT_MD = 8;
  localparam int HDR_CONTROL = 10;
  localparam int HDR_CONTROL_MD_ENABLE = 11;
  localparam int HDR_STATUS = 20;
  localparam int HDR_STATUS_INIT_DONE = 21;
  localparam int HDR_STATUS_REQ_CREDITS = 22;
  localparam int HDR_STATUS_ACTIVE_SHIFT = 23;
  localparam int HDR_STATUS_ACTIVE_MASK = 24;
  localparam int HDR_INJECT = 30;
  localparam int HDR_INJECT_CE = 31;
  localparam int HDR_INJECT_UE = 32;
  localparam int HDR_INJECT_BUF = 33;
  localparam int HDR_INJECT_PARK = 34;
  localparam int HDR_INJECT_IO_BE = 35;
  localparam int HDR_INJECT_WQ_BE = 36;
  localparam int HDR_INJECT_COMMIT = 37;
  localparam int HDR_INJECT_DMETA = 38;
  localparam int HDR_INJECT_WAIT = 39;
  localparam int HDR_INJECT_PWT_META = 44;
  localparam int HDR_IRQ_STATUS = 40;
  localparam int HDR_IRQ_STATUS_MASK = 41;
  localparam int HDR_IRQ_ENABLE = 42;
  localparam int HDR_IRQ_ENABLE_MASK = 43;
  localparam int HDR_ERR_ADDR_LO = 50;
  localparam int HDR_ERR_ADDR_HI = 51;
  localparam int HDR_ERR_INFO = 52;
  localparam int HDR_ERR_COUNT = 53;
  localparam int HDR_ERR_ADDR_LO_MASK = 54;
  localparam int HDR_ERR_ADDR_HI_MASK = 55;
  localparam int HDR_ERR_INFO_VALID = 56;
  localparam int HDR_ERR_INFO_OVERFLOW = 57;
  localparam int HDR_ERR_INFO_AGENT = 58;
  localparam int HDR_ERR_COUNT_MASK = 59;
  localparam int HDR_NUM_ERR = 60;
  localparam int HDR_ERR_CLASS = 61;
  localparam int HDR_EVT_COUNT = 70;
  localparam int HDR_NUM_EVT = 71;
  localparam int HDR_EVT = 72;
  localparam int HDR_SPAN = 80;

  import "DPI-C" function int unsigned tb_hdr(
    input int key,
    input int index
  );

  function automatic logic [APB_ADDR_W-1:0] reg_at(int key, int index = 0);
    return APB_ADDR_W'(tb_hdr(key, index));
  endfunction

  function automatic logic [APB_DATA_W-1:0] hdr(int key, int index = 0);
    return tb_hdr(key, index);
  endfunction

  // Device under test
  logic                        clk;
  logic                        rst_n;
  slice_id_t                   slice_id;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic      [ APB_ADDR_W-1:0] paddr;
  logic      [ APB_DATA_W-1:0] pwdata;
  logic      [ APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
  cfg_t                        cfg;
  logic                        buf_inject;
  logic                        pwt_inject;
  logic                        init_done;
  logic      [  TRK_CNT_W-1:0] active;
  err_evt_t  [NUM_ERR_SRC-1:0] ras_err;
  perf_vec_t                   perf;
  logic                        irq;

  wf_regs #(
      .VARIANT    (VARIANT),
      .NUM_ERR_SRC(NUM_ERR_SRC)
  ) u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .slice_id           (slice_id),
      .apb_home_psel      (psel),
      .apb_home_penable   (penable),
      .apb_home_pwrite    (pwrite),
      .apb_home_paddr     (paddr),
      .apb_home_pwdata    (pwdata),
      .home_apb_prdata    (prdata),
      .home_apb_pready    (pready),
      .home_apb_pslverr   (pslverr),
      .cfg                (cfg),
      .regs_buf_inject    (buf_inject),
      .regs_mem_pwt_inject(pwt_inject),
      .dir_ing_init_done  (init_done),
      .trk_ras_active     (active),
      .ras_err            (ras_err),
      .perf               (perf),
      .home_irq           (irq)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Results
  int mismatch_cycles;
  int checked_cycles;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 30) $display("FAIL %s: %s", NAME, what);
    end
  endfunction

  // Reference model, written from the register description
  typedef struct packed {
    bit                           md_enable;
    bit [NUM_ERR_CLS-1:0]         irq_enable;
    bit [NUM_ERR_CLS-1:0]         valid;
    bit [NUM_ERR_CLS-1:0]         overflow;
    line_addr_t [NUM_ERR_CLS-1:0] line;
    agent_id_t [NUM_ERR_CLS-1:0]  agent;
    bit [NUM_ERR_CLS-1:0][15:0]   count;
    bit [NUM_PERF-1:0][31:0]      evt;
  } model_t;

  model_t                      m;
  bit                          m_ready;
  bit                          m_irq;
  bit                          m_inject_ce;
  bit                          m_inject_ue;
  bit                          m_inject_buf;
  bit                          m_inject_park;
  bit                          m_inject_io_be;
  bit                          m_inject_wq_be;
  bit                          m_inject_commit;
  bit                          m_inject_dmeta;
  bit                          m_inject_wait;
  bit                          m_inject_pwt_meta;
  err_evt_t  [NUM_ERR_SRC-1:0] m_err_seen;
  perf_vec_t                   m_perf_seen;

  function automatic void model_reset();
    m                 = '0;
    m_ready           = 0;
    m_irq             = 0;
    m_inject_ce       = 0;
    m_inject_ue       = 0;
    m_inject_buf      = 0;
    m_inject_park     = 0;
    m_inject_io_be    = 0;
    m_inject_wq_be    = 0;
    m_inject_commit   = 0;
    m_inject_dmeta    = 0;
    m_inject_wait     = 0;
    m_inject_pwt_meta = 0;
    m_err_seen        = '0;
    m_perf_seen       = '0;
  endfunction

  // One clock edge: a write ends its access phase here, then the events seen in the
  // previous cycle are applied, so a clear and an event on one edge leave the event logged
  function automatic void model_step();
    bit [NUM_ERR_CLS-1:0] log_clear;
    bit [NUM_ERR_CLS-1:0] count_clear;
    bit [   NUM_PERF-1:0] evt_clear;
    bit                   irq_next;
    int                   hits;
    int                   first;

    irq_next    = |(m.valid & m.irq_enable);
    log_clear   = '0;
    count_clear = '0;
    evt_clear   = '0;
    m_inject_ce = 0;
    m_inject_ue = 0;
    m_inject_buf = 0;
    m_inject_park = 0;
    m_inject_io_be = 0;
    m_inject_wq_be = 0;
    m_inject_commit = 0;
    m_inject_dmeta = 0;
    m_inject_wait = 0;
    m_inject_pwt_meta = 0;

    if (m_ready && psel && penable && pwrite) begin
      if (paddr == reg_at(HDR_CONTROL)) begin
        if (VARIANT == VAR_MD && (pwdata & hdr(HDR_CONTROL_MD_ENABLE)) != 0) m.md_enable = 1;
      end
      if (paddr == reg_at(HDR_INJECT)) begin
        m_inject_ce = (pwdata & hdr(HDR_INJECT_CE)) != 0;
        m_inject_ue = (pwdata & hdr(HDR_INJECT_UE)) != 0;
        m_inject_buf = (pwdata & hdr(HDR_INJECT_BUF)) != 0;
        m_inject_park = (pwdata & hdr(HDR_INJECT_PARK)) != 0;
        m_inject_io_be = (pwdata & hdr(HDR_INJECT_IO_BE)) != 0;
        m_inject_wq_be = (pwdata & hdr(HDR_INJECT_WQ_BE)) != 0;
        m_inject_commit = VARIANT == VAR_MD && (pwdata & hdr(HDR_INJECT_COMMIT)) != 0;
        m_inject_dmeta = VARIANT == VAR_MD && (pwdata & hdr(HDR_INJECT_DMETA)) != 0;
        m_inject_wait = VARIANT == VAR_MD && (pwdata & hdr(HDR_INJECT_WAIT)) != 0;
        m_inject_pwt_meta = VARIANT == VAR_MD && (pwdata & hdr(HDR_INJECT_PWT_META)) != 0;
      end
      if (paddr == reg_at(HDR_IRQ_STATUS))
        log_clear = NUM_ERR_CLS'(pwdata & hdr(HDR_IRQ_STATUS_MASK));
      if (paddr == reg_at(HDR_IRQ_ENABLE))
        m.irq_enable = NUM_ERR_CLS'(pwdata & hdr(HDR_IRQ_ENABLE_MASK));
      for (int c = 0; c < NUM_ERR_CLS; c++) begin
        if (paddr == reg_at(HDR_ERR_COUNT, c)) count_clear[c] = 1;
      end
      for (int e = 0; e < NUM_PERF; e++) begin
        if (paddr == reg_at(HDR_EVT_COUNT, e)) evt_clear[e] = 1;
      end
    end

    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      hits  = 0;
      first = -1;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if (m_err_seen[s].hit[c]) begin
          hits++;
          if (first < 0) first = s;
        end
      end
      if (log_clear[c]) begin
        m.valid[c]    = 0;
        m.overflow[c] = 0;
      end
      if (hits > 0) begin
        if (!m.valid[c]) begin
          m.valid[c]    = 1;
          m.overflow[c] = hits > 1;
          m.line[c]     = m_err_seen[first].line_addr;
          m.agent[c]    = m_err_seen[first].agent;
        end else begin
          m.overflow[c] = 1;
        end
      end
      if (count_clear[c]) m.count[c] = 16'(hits);
      else
        m.count[c] = (int'(m.count[c]) + hits > COUNT_MAX) ? 16'(COUNT_MAX) : 16'(int'(m.count[c]) + hits);
    end

    for (int e = 0; e < NUM_PERF; e++) begin
      if (evt_clear[e]) m.evt[e] = 32'(m_perf_seen[e]);
      else m.evt[e] = m.evt[e] + 32'(m_perf_seen[e]);
    end

    m_err_seen  = ras_err;
    m_perf_seen = perf;
    m_irq       = irq_next;
    m_ready     = 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // Kept out of line because it is large and called from every transfer
  function automatic logic [APB_DATA_W-1:0] model_read(
      model_t mm, slice_id_t slice, logic done, logic [TRK_CNT_W-1:0] used,
      logic [APB_ADDR_W-1:0] addr, output bit mapped);
    /* verilator no_inline_task */
    logic [ADDR_W-1:0] pa;
    mapped = 1;
    if (addr == reg_at(HDR_ID)) begin
      return ((hdr(HDR_ID_IDENT_VALUE) << hdr(HDR_ID_IDENT_SHIFT)) & hdr(HDR_ID_IDENT_MASK)) |
          (((VARIANT == VAR_MD) ? hdr(HDR_ID_VARIANT_MD) : 0) << hdr(HDR_ID_VARIANT_SHIFT)) |
          ((APB_DATA_W'(slice) << hdr(HDR_ID_SLICE_SHIFT)) & hdr(HDR_ID_SLICE_MASK));
    end
    if (addr == reg_at(HDR_CONTROL)) return mm.md_enable ? hdr(HDR_CONTROL_MD_ENABLE) : 0;
    if (addr == reg_at(HDR_STATUS)) begin
      return (done ? hdr(HDR_STATUS_INIT_DONE) : 0) |
          ((done && (VARIANT == VAR_SF || mm.md_enable)) ? hdr(HDR_STATUS_REQ_CREDITS) : 0) |
          ((APB_DATA_W'(used) << hdr(HDR_STATUS_ACTIVE_SHIFT)) & hdr(HDR_STATUS_ACTIVE_MASK));
    end
    if (addr == reg_at(HDR_INJECT)) return 0;
    if (addr == reg_at(HDR_IRQ_STATUS)) return APB_DATA_W'(mm.valid);
    if (addr == reg_at(HDR_IRQ_ENABLE)) return APB_DATA_W'(mm.irq_enable);
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      pa = {mm.line[c], 6'b0};
      if (addr == reg_at(HDR_ERR_ADDR_LO, c)) return pa[31:0] & hdr(HDR_ERR_ADDR_LO_MASK);
      if (addr == reg_at(HDR_ERR_ADDR_HI, c)) return 32'(pa[47:32]) & hdr(HDR_ERR_ADDR_HI_MASK);
      if (addr == reg_at(HDR_ERR_INFO, c)) begin
        return (mm.valid[c] ? hdr(HDR_ERR_INFO_VALID) : 0) |
            (mm.overflow[c] ? hdr(HDR_ERR_INFO_OVERFLOW) : 0) |
            (32'(mm.agent[c]) & hdr(HDR_ERR_INFO_AGENT));
      end
      if (addr == reg_at(HDR_ERR_COUNT, c)) return mm.count[c] & hdr(HDR_ERR_COUNT_MASK);
    end
    for (int e = 0; e < NUM_PERF; e++) begin
      if (addr == reg_at(HDR_EVT_COUNT, e)) return mm.evt[e];
    end
    mapped = 0;
    return 0;
  endfunction

  // Outputs every cycle
  int inject_ce_pulses;
  int inject_ue_pulses;
  int inject_buf_pulses;
  int inject_park_pulses;
  int inject_io_be_pulses;
  int inject_wq_be_pulses;
  int inject_commit_pulses;
  int inject_dmeta_pulses;
  int inject_wait_pulses;
  int inject_pwt_meta_pulses;

  always @(negedge clk) begin
    checked_cycles++;
    if (!rst_n) begin
      if (pready || irq || cfg.inject_ce || cfg.inject_ue || buf_inject || cfg.inject_park
          || cfg.inject_io_be || cfg.inject_wq_be || cfg.inject_commit || cfg.inject_dmeta
          || cfg.inject_wait || pwt_inject) begin
        mismatch_cycles++;
        if (mismatch_cycles <= 10) $display("FAIL %s: outputs active in reset at %0t", NAME, $time);
      end
    end else begin
      if (pready !== m_ready || irq !== m_irq || cfg.md_enable !== m.md_enable
          || cfg.irq_enable !== m.irq_enable || cfg.inject_ce !== m_inject_ce
          || cfg.inject_ue !== m_inject_ue || buf_inject !== m_inject_buf
          || cfg.inject_park !== m_inject_park || cfg.inject_io_be !== m_inject_io_be
          || cfg.inject_wq_be !== m_inject_wq_be || cfg.inject_commit !== m_inject_commit
          || cfg.inject_dmeta !== m_inject_dmeta || cfg.inject_wait !== m_inject_wait
          || pwt_inject !== m_inject_pwt_meta) begin
        mismatch_cycles++;
        if (mismatch_cycles <= 10)
          $display(
              "FAIL %s: at %0t pready %b/%b irq %b/%b md %b/%b en %h/%h ce %b/%b ue %b/%b buf %b/%b",
              NAME,
              $time,
              pready,
              m_ready,
              irq,
              m_irq,
              cfg.md_enable,
              m.md_enable,
              cfg.irq_enable,
              m.irq_enable,
              cfg.inject_ce,
              m_inject_ce,
              cfg.inject_ue,
              m_inject_ue,
              buf_inject,
              m_inject_buf
          );
      end
      if (cfg.inject_ce) inject_ce_pulses++;
      if (cfg.inject_ue) inject_ue_pulses++;
      if (buf_inject) inject_buf_pulses++;
      if (cfg.inject_park) inject_park_pulses++;
      if (cfg.inject_io_be) inject_io_be_pulses++;
      if (cfg.inject_wq_be) inject_wq_be_pulses++;
      if (cfg.inject_commit) inject_commit_pulses++;
      if (cfg.inject_dmeta) inject_dmeta_pulses++;
      if (cfg.inject_wait) inject_wait_pulses++;
      if (pwt_inject) inject_pwt_meta_pulses++;
    end
  end

  // Error and event stimulus, driven just after each rising edge
  int                            err_pct;
  int                            perf_pct;
  bit                            err_storm;
  bit                            directed_valid;
  err_evt_t    [NUM_ERR_SRC-1:0] directed_err;
  int unsigned                   perf_driven    [NUM_PERF];

  always @(posedge clk) begin
    #1;
    ras_err = '0;
    perf    = '0;
    if (directed_valid) begin
      ras_err        = directed_err;
      directed_valid = 0;
    end else if (err_storm) begin
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        ras_err[s].hit       = '1;
        ras_err[s].line_addr = {$urandom, $urandom};
        ras_err[s].agent     = agent_id_t'($urandom);
      end
    end else if (err_pct > 0) begin
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        if ($urandom_range(99) < err_pct) begin
          ras_err[s].hit = NUM_ERR_CLS'($urandom & $urandom);
          if (ras_err[s].hit == '0) ras_err[s].hit[$urandom_range(NUM_ERR_CLS-1)] = 1'b1;
          ras_err[s].line_addr = {$urandom, $urandom};
          ras_err[s].agent     = agent_id_t'($urandom);
        end
      end
    end
    for (int e = 0; e < NUM_PERF; e++) begin
      if (perf_pct > 0 && $urandom_range(99) < perf_pct) begin
        perf[e] = 1'b1;
        perf_driven[e]++;
      end
    end
  end

  // Drive one set of error events for exactly one cycle
  task automatic post_err(err_evt_t [NUM_ERR_SRC-1:0] events);
    directed_err   = events;
    directed_valid = 1;
    @(posedge clk);
    #2;
  endtask

  function automatic err_evt_t make_err(logic [NUM_ERR_CLS-1:0] hit);
    err_evt_t e;
    e.hit       = hit;
    e.line_addr = {$urandom, $urandom};
    e.agent     = agent_id_t'($urandom);
    return e;
  endfunction

  // APB requester. Read data is expected as the model stood in the last cycle before the
  // access phase that completes, because that is when the completer takes its copy.
  int last_waits;
  int held_transfers;

  task automatic apb(input bit write, input logic [APB_ADDR_W-1:0] addr,
                     input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                     output bit err, output logic [APB_DATA_W-1:0] exp_data, output bit exp_mapped);
    @(negedge clk);
    psel     = 1;
    penable  = 0;
    pwrite   = write;
    paddr    = addr;
    pwdata   = wdata;
    exp_data = model_read(m, slice_id, init_done, active, addr, exp_mapped);
    @(negedge clk);
    penable    = 1;
    last_waits = 0;
    while (!pready) begin
      exp_data = model_read(m, slice_id, init_done, active, addr, exp_mapped);
      @(negedge clk);
      last_waits++;
    end
    if (last_waits != 0) held_transfers++;
    rdata = prdata;
    err   = pslverr;
    @(posedge clk);
    #2;
    psel    = 0;
    penable = 0;
  endtask

  task automatic apb_read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data,
                          input bit allow_waits = 0);
    logic [APB_DATA_W-1:0] exp_data;
    bit err;
    bit exp_mapped;
    apb(0, addr, '0, data, err, exp_data, exp_mapped);
    check(data === exp_data && err == !exp_mapped, $sformatf(
          "read %h got %h err %b, model %h err %b", addr, data, err, exp_data, !exp_mapped));
    if (!allow_waits)
      check(last_waits == 0, $sformatf("read %h took %0d wait states", addr, last_waits));
  endtask

  task automatic apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data,
                           input bit allow_waits = 0);
    logic [APB_DATA_W-1:0] rdata;
    logic [APB_DATA_W-1:0] exp_data;
    bit err;
    bit exp_mapped;
    apb(1, addr, data, rdata, err, exp_data, exp_mapped);
    check(err == !exp_mapped, $sformatf("write %h err %b, model err %b", addr, err, !exp_mapped));
    if (!allow_waits)
      check(last_waits == 0, $sformatf("write %h took %0d wait states", addr, last_waits));
  endtask

  // Read and compare with an expected value from the test as well as with the model
  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] value,
                            input string what);
    logic [APB_DATA_W-1:0] data;
    apb_read(addr, data);
    check(data === value, $sformatf("%s: read %h, expected %h", what, data, value));
  endtask

  task automatic idle(int cycles);
    repeat (cycles) @(posedge clk);
    #2;
  endtask

  function automatic logic [APB_ADDR_W-1:0] random_mapped_addr();
    int pick;
    pick = $urandom_range(9);
    case (pick)
      0: return reg_at(HDR_ID);
      1: return reg_at(HDR_CONTROL);
      2: return reg_at(HDR_STATUS);
      3: return reg_at(HDR_INJECT);
      4: return reg_at(HDR_IRQ_STATUS);
      5: return reg_at(HDR_IRQ_ENABLE);
      6: return reg_at(HDR_EVT_COUNT, $urandom_range(NUM_PERF - 1));
      default: return reg_at(HDR_ERR_ADDR_LO + $urandom_range(3), $urandom_range(NUM_ERR_CLS - 1));
    endcase
  endfunction

  // Reset, asserted between clock edges and released just after one like a synchronizer
  task automatic do_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 0;
    slice_id = slice_id_t'($urandom);
    for (int e = 0; e < NUM_PERF; e++) perf_driven[e] = 0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1;
  endtask

  // Header constants against the package
  task automatic test_header();
    check(tb_hdr(HDR_NUM_ERR, 0) == NUM_ERR_CLS, "header error class count");
    check(tb_hdr(HDR_NUM_EVT, 0) == NUM_PERF, "header event count");
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      check(tb_hdr(HDR_ERR_CLASS, c) == c, $sformatf("header error class %0d", c));
    end
    check(tb_hdr(HDR_ERR_CLASS, 0) == ERR_SLICE && tb_hdr(HDR_ERR_CLASS, 1) == ERR_PROTO && tb_hdr(
          HDR_ERR_CLASS, 2) == ERR_DIR_CE && tb_hdr(HDR_ERR_CLASS, 3) == ERR_DIR_UE && tb_hdr(
          HDR_ERR_CLASS, 4) == ERR_AXI_RD && tb_hdr(HDR_ERR_CLASS, 5) == ERR_AXI_WR && tb_hdr(
          HDR_ERR_CLASS, 6) == ERR_BUF_PAR && tb_hdr(HDR_ERR_CLASS, 7) == ERR_META,
          "header error classes follow the package");
    check(tb_hdr(HDR_EVT, 0) == PERF_REQ_ACCEPT && tb_hdr(HDR_EVT, 1) == PERF_REQ_RETRY && tb_hdr(
          HDR_EVT, 2) == PERF_CREDIT_GRANT && tb_hdr(HDR_EVT, 3) == PERF_DIR_HIT && tb_hdr(
          HDR_EVT, 4) == PERF_DIR_MISS && tb_hdr(HDR_EVT, 5) == PERF_SNP_FWD && tb_hdr(HDR_EVT, 6
          ) == PERF_SNP_INV && tb_hdr(HDR_EVT, 7) == PERF_MEM_READ && tb_hdr(HDR_EVT, 8
          ) == PERF_MEM_WRITE && tb_hdr(HDR_EVT, 9) == PERF_SPEC_DROP && tb_hdr(HDR_EVT, 10
          ) == PERF_DIR_PARK && tb_hdr(HDR_EVT, 11) == PERF_EVICT && tb_hdr(HDR_EVT, 12
          ) == PERF_DIR_PASS, "header events follow the package");
    check(tb_hdr(HDR_SPAN, 0) == (1 << APB_ADDR_W), "header window matches the APB address width");
    check(tb_hdr(HDR_ID_IDENT_VALUE, 0) == 32'h5746, "identification value");
    check(tb_hdr(HDR_INJECT_CE, 0) == 32'h1 && tb_hdr(HDR_INJECT_UE, 0) == 32'h2 && tb_hdr(
          HDR_INJECT_BUF, 0) == 32'h4, "INJECT fields");
    check(tb_hdr(HDR_INJECT_PARK, 0) == 32'h10 && tb_hdr(HDR_INJECT_IO_BE, 0) == 32'h20 && tb_hdr(
          HDR_INJECT_WQ_BE, 0) == 32'h40 && tb_hdr(HDR_INJECT_COMMIT, 0) == 32'h80 && tb_hdr(
          HDR_INJECT_DMETA, 0) == 32'h100 && tb_hdr(HDR_INJECT_WAIT, 0) == 32'h200 && tb_hdr(
          HDR_INJECT_PWT_META, 0) == 32'h400,
          "INJECT fields of the park table, byte enables and MD state");
  endtask

  // No transfer is accepted in reset, and one started in the first cycle after it completes
  task automatic test_reset_entry();
    logic [APB_DATA_W-1:0] data;
    @(posedge clk);
    #2;
    rst_n = 0;
    repeat (3) @(posedge clk);
    // a write held through most of reset must leave nothing behind
    #2;
    psel    = 1;
    penable = 0;
    pwrite  = 1;
    paddr   = reg_at(HDR_IRQ_ENABLE);
    pwdata  = '1;
    @(posedge clk);
    #2;
    penable = 1;
    repeat (6) begin
      @(posedge clk);
      check(!pready, "PREADY low during reset");
    end
    #2;
    psel    = 0;
    penable = 0;
    paddr   = reg_at(HDR_INJECT);
    pwdata  = '1;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    // first cycle after reset
    apb_read(reg_at(HDR_ID), data);
    check(last_waits == 0, "transfer set up in the first cycle after reset has no wait state");
    check(data[31:16] == 16'h5746, "ID identification value");
    expect_reg(reg_at(HDR_IRQ_ENABLE), '0, "write presented in reset was not taken");
    check(
        inject_ce_pulses == 0 && inject_ue_pulses == 0 && inject_buf_pulses == 0
          && inject_park_pulses == 0 && inject_io_be_pulses == 0 && inject_wq_be_pulses == 0
          && inject_commit_pulses == 0 && inject_dmeta_pulses == 0 && inject_wait_pulses == 0
          && inject_pwt_meta_pulses == 0,
        "no injection from reset");
  endtask

  // Every register after reset, and the whole window for PSLVERR
  task automatic test_map();
    logic [APB_DATA_W-1:0] data;
    logic [APB_DATA_W-1:0] id_value;
    id_value = (32'h5746 << 16) | ((VARIANT == VAR_MD) ? 32'h100 : 32'h0) | 32'(slice_id);
    expect_reg(reg_at(HDR_ID), id_value, "ID");
    expect_reg(reg_at(HDR_CONTROL), '0, "CONTROL after reset");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT reads zero");
    expect_reg(reg_at(HDR_IRQ_STATUS), '0, "IRQ_STATUS after reset");
    expect_reg(reg_at(HDR_IRQ_ENABLE), '0, "IRQ_ENABLE after reset");
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      expect_reg(reg_at(HDR_ERR_INFO, c), '0, $sformatf("ERR_INFO %0d after reset", c));
      expect_reg(reg_at(HDR_ERR_COUNT, c), '0, $sformatf("ERR_COUNT %0d after reset", c));
    end
    for (int e = 0; e < NUM_PERF; e++) begin
      expect_reg(reg_at(HDR_EVT_COUNT, e), '0, $sformatf("EVT_COUNT %0d after reset", e));
    end
    for (int addr = 0; addr < (1 << APB_ADDR_W); addr += 4) begin
      apb_read(APB_ADDR_W'(addr), data);
    end
    for (int i = 0; i < 64; i++) begin
      apb_read(APB_ADDR_W'($urandom) | APB_ADDR_W'($urandom_range(1, 3)), data);
      apb_write(APB_ADDR_W'($urandom) | APB_ADDR_W'($urandom_range(1, 3)), $urandom);
    end
    // writes outside the map and to read-only registers change nothing
    for (int i = 0; i < 64; i++) begin
      apb_write(APB_ADDR_W'(12'h300 + 4 * $urandom_range(0, 831)), $urandom);
    end
    apb_write(reg_at(HDR_ID), $urandom);
    apb_write(reg_at(HDR_STATUS), $urandom);
    apb_write(reg_at(HDR_ERR_INFO, 3), $urandom);
    apb_write(reg_at(HDR_ERR_ADDR_LO, 3), $urandom);
    expect_reg(reg_at(HDR_ID), id_value, "ID after writes");
    expect_reg(reg_at(HDR_IRQ_ENABLE), '0, "IRQ_ENABLE after stray writes");
    expect_reg(reg_at(HDR_IRQ_STATUS), '0, "IRQ_STATUS after stray writes");
  endtask

  task automatic test_control_status();
    logic [APB_DATA_W-1:0] credits;
    credits = hdr(HDR_STATUS_REQ_CREDITS);
    init_done = 0;
    active = 8'd0;
    expect_reg(reg_at(HDR_STATUS), '0, "STATUS before the sweep");
    init_done = 1;
    active = 8'd128;
    expect_reg(reg_at(HDR_STATUS), (VARIANT == VAR_SF ? credits : 0) | 32'h1 | (32'd128 << 8),
               "STATUS after the sweep, before the enable bit");
    apb_write(reg_at(HDR_CONTROL), 32'h0);
    expect_reg(reg_at(HDR_CONTROL), '0, "CONTROL written with zero");
    apb_write(reg_at(HDR_CONTROL), 32'h1);
    check(cfg.md_enable == (VARIANT == VAR_MD), "cfg.md_enable follows CONTROL");
    expect_reg(reg_at(HDR_CONTROL), (VARIANT == VAR_MD) ? 32'h1 : 32'h0, "CONTROL set");
    apb_write(reg_at(HDR_CONTROL), 32'h0);
    expect_reg(reg_at(HDR_CONTROL), (VARIANT == VAR_MD) ? 32'h1 : 32'h0,
               "MD enable is not cleared by a write");
    expect_reg(reg_at(HDR_STATUS), credits | 32'h1 | (32'd128 << 8), "STATUS with credits on");
    for (int i = 0; i < 20; i++) begin
      init_done = 1'($urandom);
      active = TRK_CNT_W'($urandom_range(128));
      apb_read(reg_at(HDR_STATUS), credits);
    end
    init_done = 1;
  endtask

  task automatic test_inject();
    int ce_before;
    int ue_before;
    int buf_before;
    int park_before;
    int io_be_before;
    int wq_be_before;
    int commit_before;
    int dmeta_before;
    int wait_before;
    int pwt_before;
    int md;
    md = (VARIANT == VAR_MD) ? 1 : 0;
    wq_be_before = inject_wq_be_pulses;
    commit_before = inject_commit_pulses;
    dmeta_before = inject_dmeta_pulses;
    wait_before = inject_wait_pulses;
    pwt_before = inject_pwt_meta_pulses;
    park_before = inject_park_pulses;
    io_be_before = inject_io_be_pulses;
    ce_before = inject_ce_pulses;
    ue_before = inject_ue_pulses;
    buf_before = inject_buf_pulses;
    apb_write(reg_at(HDR_INJECT), hdr(HDR_INJECT_CE));
    idle(3);
    check(inject_ce_pulses == ce_before + 1 && inject_ue_pulses == ue_before,
          "one single-bit injection pulse");
    apb_write(reg_at(HDR_INJECT), hdr(HDR_INJECT_UE));
    idle(3);
    check(inject_ce_pulses == ce_before + 1 && inject_ue_pulses == ue_before + 1,
          "one double-bit injection pulse");
    apb_write(reg_at(HDR_INJECT), hdr(HDR_INJECT_CE) | hdr(HDR_INJECT_UE));
    apb_write(reg_at(HDR_INJECT), hdr(HDR_INJECT_CE) | hdr(HDR_INJECT_UE));
    apb_write(reg_at(HDR_INJECT), 32'h0);
    idle(3);
    check(inject_ce_pulses == ce_before + 3 && inject_ue_pulses == ue_before + 3,
          "back-to-back injection writes give one pulse each");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT reads zero");
    check(inject_buf_pulses == buf_before, "directory injections leave the data buffer alone");

    // data buffer parity, bit 2, alone and with the directory bits
    apb_write(reg_at(HDR_INJECT), 32'h4);
    idle(3);
    check(
        inject_buf_pulses == buf_before + 1 && inject_ce_pulses == ce_before + 3 &&
              inject_ue_pulses == ue_before + 3,
        "one data buffer injection pulse");
    apb_write(reg_at(HDR_INJECT), 32'h7);
    idle(3);
    check(
        inject_buf_pulses == buf_before + 2 && inject_ce_pulses == ce_before + 4 &&
              inject_ue_pulses == ue_before + 4,
        "all three injections from one write");
    check(inject_park_pulses == park_before && inject_io_be_pulses == io_be_before,
          "directory and data buffer injections leave the park table and byte enables alone");

    // park table, bit 4, and byte-enable store, bit 5
    apb_write(reg_at(HDR_INJECT), 32'h10);
    idle(3);
    check(
        inject_park_pulses == park_before + 1 && inject_io_be_pulses == io_be_before
          && inject_buf_pulses == buf_before + 2 && inject_ce_pulses == ce_before + 4,
        "one park table injection pulse");
    apb_write(reg_at(HDR_INJECT), 32'h20);
    idle(3);
    check(
        inject_park_pulses == park_before + 1 && inject_io_be_pulses == io_be_before + 1
          && inject_buf_pulses == buf_before + 2 && inject_ue_pulses == ue_before + 4,
        "one byte-enable store injection pulse");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT reads zero after PARK and IO_BE");
    apb_write(reg_at(HDR_INJECT), 32'hFFFF_FFF8);
    idle(3);
    check(
        inject_buf_pulses == buf_before + 2 && inject_ce_pulses == ce_before + 4 &&
              inject_ue_pulses == ue_before + 4 && inject_park_pulses == park_before + 2 &&
              inject_io_be_pulses == io_be_before + 2,
        "bits 4 and 5 inject from a write of every upper bit");
    check(
        inject_wq_be_pulses == wq_be_before + 1 && inject_commit_pulses == commit_before + md
          && inject_dmeta_pulses == dmeta_before + md && inject_wait_pulses == wait_before + md,
        "bits 6 to 9 inject from a write of every upper bit, 7 to 9 in MD only");
    check(inject_pwt_meta_pulses == pwt_before + md,
          "bit 10 injects from a write of every upper bit in MD only");

    // write queue's byte enables, bit 6, and the MD committed state, metadata table and
    // waiting requests, bits 7 to 9, one at a time
    apb_write(reg_at(HDR_INJECT), 32'h40);
    idle(3);
    check(
        inject_wq_be_pulses == wq_be_before + 2 && inject_commit_pulses == commit_before + md
          && inject_io_be_pulses == io_be_before + 2 && inject_park_pulses == park_before + 2,
        "one write-queue byte-enable injection pulse");
    apb_write(reg_at(HDR_INJECT), 32'h80);
    idle(3);
    check(
        inject_commit_pulses == commit_before + 2 * md && inject_wq_be_pulses == wq_be_before + 2
          && inject_dmeta_pulses == dmeta_before + md && inject_wait_pulses == wait_before + md,
        "one committed-state injection pulse in MD, none in SF");
    apb_write(reg_at(HDR_INJECT), 32'h100);
    idle(3);
    check(
        inject_dmeta_pulses == dmeta_before + 2 * md
          && inject_commit_pulses == commit_before + 2 * md
          && inject_wait_pulses == wait_before + md && inject_wq_be_pulses == wq_be_before + 2,
        "one metadata-table injection pulse in MD, none in SF");
    apb_write(reg_at(HDR_INJECT), 32'h200);
    idle(3);
    check(
        inject_wait_pulses == wait_before + 2 * md && inject_dmeta_pulses == dmeta_before + 2 * md
          && inject_commit_pulses == commit_before + 2 * md
          && inject_wq_be_pulses == wq_be_before + 2
          && inject_ce_pulses == ce_before + 4 && inject_buf_pulses == buf_before + 2,
        "one waiting-request injection pulse in MD, none in SF");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT reads zero after bits 6 to 9");

    // pending-write metadata, bit 10
    apb_write(reg_at(HDR_INJECT), 32'h400);
    idle(3);
    check(
        inject_pwt_meta_pulses == pwt_before + 2 * md && inject_wait_pulses == wait_before + 2 * md
          && inject_dmeta_pulses == dmeta_before + 2 * md
          && inject_commit_pulses == commit_before + 2 * md
          && inject_wq_be_pulses == wq_be_before + 2 && inject_buf_pulses == buf_before + 2,
        "one pending-write metadata injection pulse in MD, none in SF");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT reads zero after bit 10");

    apb_write(reg_at(HDR_INJECT), 32'hFFFF_F800);
    idle(3);
    check(
        inject_buf_pulses == buf_before + 2 && inject_ce_pulses == ce_before + 4 &&
              inject_ue_pulses == ue_before + 4 && inject_park_pulses == park_before + 2 &&
              inject_io_be_pulses == io_be_before + 2 && inject_wq_be_pulses == wq_be_before + 2
              && inject_commit_pulses == commit_before + 2 * md
              && inject_dmeta_pulses == dmeta_before + 2 * md
              && inject_wait_pulses == wait_before + 2 * md
              && inject_pwt_meta_pulses == pwt_before + 2 * md,
        "bits above 10 inject nothing");
    expect_reg(reg_at(HDR_INJECT), '0, "INJECT still reads zero");
  endtask

  task automatic test_logs();
    err_evt_t [NUM_ERR_SRC-1:0] events;
    logic [ADDR_W-1:0] pa;
    int source;
    int second;
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      // first event
      source = $urandom_range(NUM_ERR_SRC - 1);
      events = '0;
      events[source] = make_err(NUM_ERR_CLS'(1) << c);
      pa = {events[source].line_addr, 6'b0};
      post_err(events);
      idle(2);
      expect_reg(reg_at(HDR_ERR_INFO, c), 32'h8000_0000 | 32'(events[source].agent), $sformatf(
                 "class %0d first event logged", c));
      expect_reg(reg_at(HDR_ERR_ADDR_LO, c), pa[31:0], $sformatf("class %0d address low", c));
      expect_reg(reg_at(HDR_ERR_ADDR_HI, c), 32'(pa[47:32]), $sformatf("class %0d address high", c
                 ));
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'd1, $sformatf("class %0d count", c));
      expect_reg(reg_at(HDR_IRQ_STATUS), 32'(1) << c, $sformatf("class %0d status bit", c));
      check(!irq, "no interrupt while disabled");

      // second event keeps the first and sets overflow
      events = '0;
      events[NUM_ERR_SRC-1-source] = make_err(NUM_ERR_CLS'(1) << c);
      post_err(events);
      idle(2);
      expect_reg(reg_at(HDR_ERR_ADDR_LO, c), pa[31:0], $sformatf("class %0d keeps first address", c
                 ));
      expect_reg(reg_at(HDR_ERR_INFO, c), 32'hC000_0000 | (m.agent[c] & 32'h1f), $sformatf(
                 "class %0d overflow", c));
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'd2, $sformatf("class %0d count of two", c));

      // interrupt on enable, off on clear
      apb_write(reg_at(HDR_IRQ_ENABLE), 32'(1) << c);
      idle(2);
      check(irq, $sformatf("class %0d interrupt when enabled", c));
      apb_write(reg_at(HDR_IRQ_STATUS), ~(32'(1) << c));
      idle(2);
      check(irq, "clearing other classes leaves the interrupt");
      apb_write(reg_at(HDR_IRQ_STATUS), 32'(1) << c);
      idle(2);
      check(!irq, $sformatf("class %0d interrupt cleared", c));
      expect_reg(reg_at(HDR_ERR_INFO, c), 32'(m.agent[c]) & 32'h1f, $sformatf(
                 "class %0d log cleared", c));
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'd2, "clearing the log keeps the count");
      apb_write(reg_at(HDR_ERR_COUNT, c), $urandom);
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'd0, "count cleared by a write");

      // two sources in one cycle: the lower index is logged
      source = $urandom_range(NUM_ERR_SRC - 2);
      second = $urandom_range(source + 1, NUM_ERR_SRC - 1);
      events = '0;
      events[source] = make_err(NUM_ERR_CLS'(1) << c);
      events[second] = make_err(NUM_ERR_CLS'(1) << c);
      pa = {events[source].line_addr, 6'b0};
      post_err(events);
      idle(2);
      expect_reg(reg_at(HDR_ERR_ADDR_LO, c), pa[31:0], "lower source logged first");
      expect_reg(reg_at(HDR_ERR_INFO, c), 32'hC000_0000 | 32'(events[source].agent),
                 "two in one cycle set overflow");
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'd2, "two in one cycle count two");
      apb_write(reg_at(HDR_IRQ_STATUS), 32'(1) << c);
      apb_write(reg_at(HDR_ERR_COUNT, c), 0);
      apb_write(reg_at(HDR_IRQ_ENABLE), 0);
    end

    // one event hitting every class
    events = '0;
    events[2] = make_err('1);
    post_err(events);
    idle(2);
    expect_reg(reg_at(HDR_IRQ_STATUS), 32'hFF, "one event logs in every class it names");
    apb_write(reg_at(HDR_IRQ_ENABLE), 32'h80);
    idle(2);
    check(irq, "interrupt from the highest class");
    apb_write(reg_at(HDR_IRQ_STATUS), 32'hFF);
    apb_write(reg_at(HDR_IRQ_ENABLE), 0);
    for (int c = 0; c < NUM_ERR_CLS; c++) apb_write(reg_at(HDR_ERR_COUNT, c), 0);
  endtask

  // Sources of the slice as the interface numbers them: a read error and a write error of the
  // memory interface in one cycle keep their own lines, and three protocol errors of the ingress
  // in one cycle count three with the request's logged
  task automatic test_sources();
    err_evt_t [NUM_ERR_SRC-1:0] events;
    logic [ADDR_W-1:0] pa_rd;
    logic [ADDR_W-1:0] pa_wr;
    logic [ADDR_W-1:0] pa_req;
    events = '0;
    events[4] = make_err(NUM_ERR_CLS'(1) << ERR_AXI_RD);
    events[4].agent = HOME_ID;
    events[8] = make_err(NUM_ERR_CLS'(1) << ERR_AXI_WR);
    events[8].agent = HOME_ID;
    pa_rd = {events[4].line_addr, 6'b0};
    pa_wr = {events[8].line_addr, 6'b0};
    post_err(events);
    idle(2);
    expect_reg(reg_at(HDR_ERR_ADDR_LO, ERR_AXI_RD), pa_rd[31:0], "read error keeps its line");
    expect_reg(reg_at(HDR_ERR_ADDR_HI, ERR_AXI_RD), 32'(pa_rd[47:32]), "read error line high");
    expect_reg(reg_at(HDR_ERR_ADDR_LO, ERR_AXI_WR), pa_wr[31:0], "write error keeps its line");
    expect_reg(reg_at(HDR_ERR_ADDR_HI, ERR_AXI_WR), 32'(pa_wr[47:32]), "write error line high");
    expect_reg(reg_at(HDR_ERR_INFO, ERR_AXI_RD), 32'h8000_001F, "read error log, no overflow");
    expect_reg(reg_at(HDR_ERR_INFO, ERR_AXI_WR), 32'h8000_001F, "write error log, no overflow");

    events = '0;
    events[7] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    events[6] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    events[0] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    pa_req = {events[0].line_addr, 6'b0};
    post_err(events);
    idle(2);
    expect_reg(reg_at(HDR_ERR_ADDR_LO, ERR_PROTO), pa_req[31:0], "request error logged first");
    expect_reg(reg_at(HDR_ERR_INFO, ERR_PROTO), 32'hC000_0000 | 32'(events[0].agent),
               "three protocol errors set overflow");
    expect_reg(reg_at(HDR_ERR_COUNT, ERR_PROTO), 32'd3, "three protocol errors count three");
    apb_write(reg_at(HDR_IRQ_STATUS), 32'hFF);
    for (int c = 0; c < NUM_ERR_CLS; c++) apb_write(reg_at(HDR_ERR_COUNT, c), 0);
  endtask

  // A clearing write whose edge also applies an event: the event survives the clear
  task automatic test_same_edge();
    err_evt_t [NUM_ERR_SRC-1:0] events;
    logic [ADDR_W-1:0] pa;
    events = '0;
    events[1] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    post_err(events);
    idle(2);
    apb_write(reg_at(HDR_ERR_COUNT, ERR_PROTO), 0);
    events[1] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    pa = {events[1].line_addr, 6'b0};
    fork
      apb_write(reg_at(HDR_IRQ_STATUS), 32'(1) << ERR_PROTO);
      begin
        @(negedge clk);
        #1;
        directed_err   = events;
        directed_valid = 1;
      end
    join
    idle(2);
    expect_reg(reg_at(HDR_ERR_INFO, ERR_PROTO), 32'h8000_0000 | 32'(events[1].agent),
               "event on the clearing edge opens a new log");
    expect_reg(reg_at(HDR_ERR_ADDR_LO, ERR_PROTO), pa[31:0], "new log holds the new address");
    expect_reg(reg_at(HDR_ERR_COUNT, ERR_PROTO), 32'd1, "count runs on through a log clear");

    events[1] = make_err(NUM_ERR_CLS'(1) << ERR_PROTO);
    fork
      apb_write(reg_at(HDR_ERR_COUNT, ERR_PROTO), 0);
      begin
        @(negedge clk);
        #1;
        directed_err   = events;
        directed_valid = 1;
      end
    join
    idle(2);
    expect_reg(reg_at(HDR_ERR_COUNT, ERR_PROTO), 32'd1, "event on the clearing edge is counted");

    apb_write(reg_at(HDR_EVT_COUNT, PERF_SNP_FWD), 0);
    expect_reg(reg_at(HDR_EVT_COUNT, PERF_SNP_FWD), 32'd0, "event counter cleared");
    apb_write(reg_at(HDR_IRQ_STATUS), 32'hFF);
    apb_write(reg_at(HDR_ERR_COUNT, ERR_PROTO), 0);
  endtask

  task automatic test_saturation();
    err_storm = 1;
    idle(11000);
    err_storm = 0;
    idle(3);
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      expect_reg(reg_at(HDR_ERR_COUNT, c), 32'hFFFF, $sformatf("class %0d count saturates", c));
    end
    expect_reg(reg_at(HDR_IRQ_STATUS), 32'hFF, "storm logs every class");
    for (int c = 0; c < NUM_ERR_CLS; c++) apb_write(reg_at(HDR_ERR_COUNT, c), 0);
    apb_write(reg_at(HDR_IRQ_STATUS), 32'hFF);
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      expect_reg(reg_at(HDR_ERR_COUNT, c), 0, $sformatf("class %0d count cleared", c));
    end
  endtask

  task automatic test_events();
    for (int e = 0; e < NUM_PERF; e++) apb_write(reg_at(HDR_EVT_COUNT, e), 0);
    idle(2);
    for (int e = 0; e < NUM_PERF; e++) perf_driven[e] = 0;
    perf_pct = 40;
    idle(700);
    perf_pct = 0;
    idle(3);
    for (int e = 0; e < NUM_PERF; e++) begin
      expect_reg(reg_at(HDR_EVT_COUNT, e), perf_driven[e], $sformatf("event %0d count", e));
    end
    // counting continues while software reads
    perf_pct = 60;
    for (int i = 0; i < 200; i++) begin
      logic [APB_DATA_W-1:0] data;
      if ($urandom_range(3) == 0) apb_write(reg_at(HDR_EVT_COUNT, $urandom_range(NUM_PERF - 1)), 0);
      else apb_read(reg_at(HDR_EVT_COUNT, $urandom_range(NUM_PERF - 1)), data);
    end
    perf_pct = 0;
  endtask

  // Random transfers against random errors and events
  task automatic random_traffic(int transfers, bit allow_waits);
    logic [APB_DATA_W-1:0] data;
    logic [APB_ADDR_W-1:0] addr;
    int pick;
    for (int i = 0; i < transfers; i++) begin
      if ($urandom_range(15) == 0) begin
        init_done = 1'($urandom);
        active = TRK_CNT_W'($urandom_range(128));
      end
      pick = $urandom_range(99);
      if (pick < 45) begin
        apb_read(random_mapped_addr(), data, allow_waits);
      end else if (pick < 50) begin
        apb_read(APB_ADDR_W'($urandom), data, allow_waits);
      end else if (pick < 65) begin
        apb_write(reg_at(HDR_IRQ_STATUS), $urandom, allow_waits);
      end else if (pick < 75) begin
        apb_write(reg_at(HDR_IRQ_ENABLE), $urandom, allow_waits);
      end else if (pick < 82) begin
        apb_write(reg_at(HDR_ERR_COUNT, $urandom_range(NUM_ERR_CLS - 1)), $urandom, allow_waits);
      end else if (pick < 88) begin
        apb_write(reg_at(HDR_EVT_COUNT, $urandom_range(NUM_PERF - 1)), $urandom, allow_waits);
      end else if (pick < 92) begin
        apb_write(reg_at(HDR_INJECT), $urandom, allow_waits);
      end else if (pick < 94) begin
        apb_write(reg_at(HDR_CONTROL), $urandom, allow_waits);
      end else begin
        addr = APB_ADDR_W'($urandom);
        apb_write(addr, $urandom, allow_waits);
      end
      if ($urandom_range(7) == 0) idle($urandom_range(1, 4));
    end
  endtask

  task automatic test_random();
    err_pct  = 4;
    perf_pct = 30;
    random_traffic(3000, 0);
    err_pct = 40;
    random_traffic(1000, 0);
    err_pct  = 0;
    perf_pct = 0;
  endtask

  // Reset in the middle of traffic: a transfer caught by it completes after it, and a
  // transfer set up in the first cycle after it has no wait state
  task automatic test_reset_in_traffic();
    logic [APB_DATA_W-1:0] data;
    held_transfers = 0;
    for (int round = 0; round < 12; round++) begin
      err_pct  = 10;
      perf_pct = 30;
      fork
        random_traffic(150, 1);
        begin
          repeat ($urandom_range(20, 300)) @(posedge clk);
          do_reset($urandom_range(1, 12));
        end
      join
      err_pct  = 0;
      perf_pct = 0;
      do_reset($urandom_range(1, 12));
      apb_read(random_mapped_addr(), data);
      check(last_waits == 0, "first transfer after a reset in traffic has no wait state");
      random_traffic(30, 0);
    end
    check(held_transfers != 0, "some transfer was held through a reset and completed after it");
    init_done = 1;
  endtask

  int unsigned seed;

  initial begin
    seed = 0;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(SEED + seed));
    done            = 0;
    passed          = 0;
    failed          = 0;
    mismatch_cycles = 0;
    checked_cycles  = 0;
    rst_n           = 1;
    slice_id        = slice_id_t'($urandom);
    psel            = 0;
    penable         = 0;
    pwrite          = 0;
    paddr           = '0;
    pwdata          = '0;
    init_done       = 0;
    active          = '0;
    ras_err         = '0;
    perf            = '0;
    err_pct         = 0;
    perf_pct        = 0;
    err_storm       = 0;
    directed_valid  = 0;
    directed_err    = '0;
    for (int e = 0; e < NUM_PERF; e++) perf_driven[e] = 0;

    test_header();
    test_reset_entry();
    test_map();
    test_control_status();
    test_inject();
    test_logs();
    test_sources();
    test_same_edge();
    test_saturation();
    test_events();
    test_random();
    test_reset_in_traffic();
    test_random();

    check(
        mismatch_cycles == 0, $sformatf(
        "outputs matched the model in %0d cycles (%0d mismatched)", checked_cycles, mismatch_cycles
        ));
    $display("regs %s: %0d passed, %0d failed", NAME, passed, failed);
    done = 1;
  end

endmodule
