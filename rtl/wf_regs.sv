module wf_regs
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF,
    parameter int unsigned NUM_ERR_SRC = 6
) (
    input logic clk,
    input logic rst_n,
    input slice_id_t slice_id,

    input  logic                  apb_home_psel,
    input  logic                  apb_home_penable,
    input  logic                  apb_home_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_home_paddr,
    input  logic [APB_DATA_W-1:0] apb_home_pwdata,
    output logic [APB_DATA_W-1:0] home_apb_prdata,
    output logic                  home_apb_pready,
    output logic                  home_apb_pslverr,

    output cfg_t cfg,
    input logic dir_ing_init_done,
    input logic [TRK_CNT_W-1:0] trk_ras_active,
    input err_evt_t [NUM_ERR_SRC-1:0] ras_err,
    input perf_vec_t perf,
    output logic home_irq
);
endmodule
