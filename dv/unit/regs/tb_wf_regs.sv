// Register block testbench: one SF and one MD instance, each against its own model
module tb_wf_regs;
  import wf_pkg::*;

  bit done_sf;
  bit done_md;
  int passed_sf;
  int passed_md;
  int failed_sf;
  int failed_md;

  tb_wf_regs_env #(
      .VARIANT(VAR_SF),
      .SEED   (11)
  ) u_sf (
      .done  (done_sf),
      .passed(passed_sf),
      .failed(failed_sf)
  );

  tb_wf_regs_env #(
      .VARIANT(VAR_MD),
      .SEED   (23)
  ) u_md (
      .done  (done_md),
      .passed(passed_md),
      .failed(failed_md)
  );

  initial begin
    wait (done_sf && done_md);
    $display("regs: %0d passed, %0d failed", passed_sf + passed_md, failed_sf + failed_md);
    if (failed_sf + failed_md != 0) $fatal(1, "regs failed");
    $finish;
  end

endmodule
