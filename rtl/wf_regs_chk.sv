// APB completer and register block checks
// The checks sample the asynchronous reset on the clock
/* verilator lint_off SYNCASYNCNET */
module wf_regs_chk
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF
) (
    input logic clk,
    input logic rst_n,

    input logic                  apb_home_psel,
    input logic                  apb_home_penable,
    input logic                  apb_home_pwrite,
    input logic [APB_ADDR_W-1:0] apb_home_paddr,
    input logic [APB_DATA_W-1:0] apb_home_pwdata,
    input logic [APB_DATA_W-1:0] home_apb_prdata,
    input logic                  home_apb_pready,
    input logic                  home_apb_pslverr,

    input cfg_t                   cfg,
    input logic                   regs_buf_inject,
    input logic                   regs_mem_pwt_inject,
    input logic                   home_irq,
    input logic [NUM_ERR_CLS-1:0] log_valid,
    input logic [NUM_ERR_CLS-1:0] log_overflow
);

  logic apb_setup;
  logic apb_access;
  logic apb_done;

  assign apb_setup  = apb_home_psel && !apb_home_penable;
  assign apb_access = apb_home_psel && apb_home_penable;
  assign apb_done   = apb_access && home_apb_pready;

  // Reset: sampled on the clock while reset is held, so not disabled by it
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !home_apb_pready);
  a_outputs_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !home_irq && !home_apb_pslverr && !cfg.inject_ce && !cfg.inject_ue && !cfg.inject_meta
      && !cfg.inject_park && !cfg.inject_io_be && !cfg.inject_wq_be && !cfg.inject_commit
      && !cfg.inject_dmeta && !cfg.inject_wait && !regs_mem_pwt_inject
      && !regs_buf_inject);

  // Requester side of the protocol
  a_penable_needs_psel :
  assert property (@(posedge clk) disable iff (!rst_n) apb_home_penable |-> apb_home_psel);
  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> apb_access);
  a_setup_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_setup |=> $stable(
      apb_home_paddr
  ) && $stable(
      apb_home_pwrite
  ) && $stable(
      apb_home_pwdata
  ));
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_access && !home_apb_pready |=>
      apb_access && $stable(
      apb_home_paddr
  ) && $stable(
      apb_home_pwrite
  ) && $stable(
      apb_home_pwdata
  ));
  a_done_drops_penable :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done |=> !apb_home_penable);

  // Completer side
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && apb_access |-> home_apb_pready);
  a_slverr_in_access_only :
  assert property (@(posedge clk) disable iff (!rst_n) home_apb_pslverr |-> apb_access);
  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) apb_done && !apb_home_pwrite |-> !$isunknown(
      home_apb_prdata
  ));
  a_rdata_idle_zero :
  assert property (@(posedge clk) disable iff (!rst_n) !apb_access |-> home_apb_prdata == '0);

  // Logs and configuration
  a_overflow_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (log_overflow & ~log_valid) == '0);
  a_inject_ce_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_ce |=> !cfg.inject_ce);
  a_inject_ue_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_ue |=> !cfg.inject_ue);
  a_inject_meta_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_meta |=> !cfg.inject_meta);
  a_inject_meta_variant :
  assert property (@(posedge clk) disable iff (!rst_n) !(VARIANT == VAR_SF && cfg.inject_meta));
  a_inject_park_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_park |=> !cfg.inject_park);
  a_inject_io_be_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_io_be |=> !cfg.inject_io_be);
  a_inject_wq_be_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_wq_be |=> !cfg.inject_wq_be);
  a_inject_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_commit |=> !cfg.inject_commit);
  a_inject_dmeta_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_dmeta |=> !cfg.inject_dmeta);
  a_inject_wait_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.inject_wait |=> !cfg.inject_wait);
  a_inject_pwt_meta_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      regs_mem_pwt_inject |=> !regs_mem_pwt_inject);
  a_inject_md_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(VARIANT == VAR_SF && (cfg.inject_commit || cfg.inject_dmeta || cfg.inject_wait
      || regs_mem_pwt_inject)));
  a_inject_buf_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) regs_buf_inject |=> !regs_buf_inject);
  a_md_enable_variant :
  assert property (@(posedge clk) disable iff (!rst_n) !(VARIANT == VAR_SF && cfg.md_enable));
  a_md_enable_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) cfg.md_enable |=> cfg.md_enable);
  a_irq_source :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> home_irq == $past(
      |(log_valid & cfg.irq_enable)
  ));

endmodule

bind wf_regs wf_regs_chk #(
    .VARIANT(VARIANT)
) u_regs_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .apb_home_psel      (apb_home_psel),
    .apb_home_penable   (apb_home_penable),
    .apb_home_pwrite    (apb_home_pwrite),
    .apb_home_paddr     (apb_home_paddr),
    .apb_home_pwdata    (apb_home_pwdata),
    .home_apb_prdata    (home_apb_prdata),
    .home_apb_pready    (home_apb_pready),
    .home_apb_pslverr   (home_apb_pslverr),
    .cfg                (cfg),
    .regs_buf_inject    (regs_buf_inject),
    .regs_mem_pwt_inject(regs_mem_pwt_inject),
    .home_irq           (home_irq),
    .log_valid          (log_valid),
    .log_overflow       (log_overflow)
);
