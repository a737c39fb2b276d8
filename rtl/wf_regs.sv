// APB register block with identification, control and status, error logs, the interrupt, error
// injection and event counters. Transfers complete without wait states. Read data and PSLVERR
// are taken in the setup phase and registered, so every APB output comes from a flop. PREADY is
// held low through reset and its first cycle out, so nothing is accepted in reset.
module wf_regs
  import wf_pkg::*;
#(
    parameter variant_e VARIANT = VAR_SF,
    parameter int unsigned NUM_ERR_SRC = 9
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
    output logic regs_buf_inject,
    output logic regs_mem_pwt_inject,
    input logic dir_ing_init_done,
    input logic [TRK_CNT_W-1:0] trk_ras_active,
    input err_evt_t [NUM_ERR_SRC-1:0] ras_err,
    input perf_vec_t perf,
    output logic home_irq
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] REG_CONTROL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] REG_INJECT = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_STATUS = 12'h010;
  localparam logic [APB_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h014;
  localparam logic [APB_ADDR_W-1:0] REG_ERR_BASE = 12'h100;
  localparam logic [APB_ADDR_W-1:0] REG_EVT_BASE = 12'h200;

  // Per-class error block, 16 bytes per class
  localparam int unsigned ERR_CLS_LSB = 4;
  localparam int unsigned ERR_CLS_W = $clog2(NUM_ERR_CLS);
  localparam int unsigned ERR_BLOCK_LSB = ERR_CLS_LSB + ERR_CLS_W;
  localparam logic [1:0] ERR_FIELD_ADDR_LO = 2'd0;
  localparam logic [1:0] ERR_FIELD_ADDR_HI = 2'd1;
  localparam logic [1:0] ERR_FIELD_INFO = 2'd2;
  localparam logic [1:0] ERR_FIELD_COUNT = 2'd3;

  // Event counters, 4 bytes each
  localparam int unsigned EVT_IDX_W = 6;
  localparam int unsigned EVT_BLOCK_LSB = 2 + EVT_IDX_W;
  localparam int unsigned EVT_W = 32;

  // Fields
  localparam logic [15:0] ID_IDENT = 16'h5746;
  localparam int unsigned ID_IDENT_LSB = 16;
  localparam int unsigned ID_VARIANT_BIT = 8;
  localparam int unsigned STATUS_INIT_DONE_BIT = 0;
  localparam int unsigned STATUS_REQ_CREDITS_BIT = 1;
  localparam int unsigned STATUS_ACTIVE_LSB = 8;
  localparam int unsigned CONTROL_MD_ENABLE_BIT = 0;
  localparam int unsigned INJECT_CE_BIT = 0;
  localparam int unsigned INJECT_UE_BIT = 1;
  localparam int unsigned INJECT_BUF_BIT = 2;
  localparam int unsigned INJECT_META_BIT = 3;
  localparam int unsigned INJECT_PARK_BIT = 4;
  localparam int unsigned INJECT_IO_BE_BIT = 5;
  localparam int unsigned INJECT_WQ_BE_BIT = 6;
  localparam int unsigned INJECT_COMMIT_BIT = 7;
  localparam int unsigned INJECT_DMETA_BIT = 8;
  localparam int unsigned INJECT_WAIT_BIT = 9;
  localparam int unsigned INJECT_PWT_META_BIT = 10;
  localparam int unsigned ERR_INFO_VALID_BIT = 31;
  localparam int unsigned ERR_INFO_OVERFLOW_BIT = 30;
  localparam int unsigned ERR_COUNT_W = 16;

  // APB
  logic                                          apb_ready_q;
  logic                                          apb_capture;
  logic                                          apb_write;
  logic       [ APB_DATA_W-1:0]                  apb_rdata_q;
  logic                                          apb_slverr_q;
  logic       [ APB_DATA_W-1:0]                  read_data;
  logic                                          mapped;

  // Decode
  logic                                          sel_err;
  logic       [  ERR_CLS_W-1:0]                  sel_err_cls;
  logic       [            1:0]                  sel_err_field;
  logic                                          sel_evt;
  logic       [  EVT_IDX_W-1:0]                  sel_evt_idx;
  logic                                          wr_control;
  logic                                          wr_inject;
  logic                                          wr_irq_status;
  logic                                          wr_irq_enable;
  logic       [NUM_ERR_CLS-1:0]                  wr_err_count;
  logic       [   NUM_PERF-1:0]                  wr_evt;

  // Configuration
  logic                                          md_enable_q;
  logic                                          inject_ce_q;
  logic                                          inject_ue_q;
  logic                                          inject_buf_q;
  logic                                          inject_meta_q;
  logic                                          inject_park_q;
  logic                                          inject_io_be_q;
  logic                                          inject_wq_be_q;
  logic                                          inject_commit_q;
  logic                                          inject_dmeta_q;
  logic                                          inject_wait_q;
  logic                                          inject_pwt_meta_q;
  logic       [NUM_ERR_CLS-1:0]                  irq_enable_q;
  logic                                          irq_q;
  logic                                          req_credits;

  // Error logs
  logic       [NUM_ERR_CLS-1:0]                  log_valid;
  logic       [NUM_ERR_CLS-1:0]                  log_overflow;
  line_addr_t [NUM_ERR_CLS-1:0]                  log_line_addr;
  agent_id_t  [NUM_ERR_CLS-1:0]                  log_agent;
  logic       [NUM_ERR_CLS-1:0][ERR_COUNT_W-1:0] log_count;
  logic       [NUM_ERR_CLS-1:0]                  log_clear;
  addr_t                                         sel_err_pa;

  // Event counters
  perf_vec_t                                     perf_q;
  logic       [   NUM_PERF-1:0][      EVT_W-1:0] evt_q;

  // Transfer phases
  assign apb_capture = apb_home_psel && !(apb_home_penable && apb_ready_q);
  assign apb_write   = apb_home_psel && apb_home_penable && apb_ready_q && apb_home_pwrite;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_ready_q <= 1'b0;
    end else begin
      apb_ready_q <= 1'b1;
    end
  end

  // Address decode
  assign sel_err = (apb_home_paddr[APB_ADDR_W-1:ERR_BLOCK_LSB] == REG_ERR_BASE[APB_ADDR_W-1:ERR_BLOCK_LSB]);
  assign sel_err_cls = apb_home_paddr[ERR_BLOCK_LSB-1:ERR_CLS_LSB];
  assign sel_err_field = apb_home_paddr[ERR_CLS_LSB-1:2];
  assign sel_evt = (apb_home_paddr[APB_ADDR_W-1:EVT_BLOCK_LSB] == REG_EVT_BASE[APB_ADDR_W-1:EVT_BLOCK_LSB])
      && (apb_home_paddr[EVT_BLOCK_LSB-1:2] < EVT_IDX_W'(NUM_PERF));
  assign sel_evt_idx = apb_home_paddr[EVT_BLOCK_LSB-1:2];
  assign sel_err_pa = {log_line_addr[sel_err_cls], {LINE_OFS_W{1'b0}}};
  assign req_credits = dir_ing_init_done && ((VARIANT == VAR_SF) || md_enable_q);

  // Read mux
  always_comb begin
    read_data = '0;
    mapped    = 1'b0;
    if (apb_home_paddr[1:0] == 2'b00) begin
      if (sel_err) begin
        mapped = 1'b1;
        unique case (sel_err_field)
          ERR_FIELD_ADDR_LO: read_data = sel_err_pa[APB_DATA_W-1:0];
          ERR_FIELD_ADDR_HI: read_data = APB_DATA_W'(sel_err_pa[ADDR_W-1:APB_DATA_W]);
          ERR_FIELD_INFO: begin
            read_data[ERR_INFO_VALID_BIT] = log_valid[sel_err_cls];
            read_data[ERR_INFO_OVERFLOW_BIT] = log_overflow[sel_err_cls];
            read_data[AGENT_W-1:0] = log_agent[sel_err_cls];
          end
          default: read_data = APB_DATA_W'(log_count[sel_err_cls]);
        endcase
      end else if (sel_evt) begin
        mapped    = 1'b1;
        read_data = evt_q[sel_evt_idx[$clog2(NUM_PERF)-1:0]];
      end else begin
        unique case (apb_home_paddr)
          REG_ID: begin
            mapped = 1'b1;
            read_data[APB_DATA_W-1:ID_IDENT_LSB] = ID_IDENT;
            read_data[ID_VARIANT_BIT] = (VARIANT == VAR_MD);
            read_data[SLICE_W-1:0] = slice_id;
          end
          REG_CONTROL: begin
            mapped = 1'b1;
            read_data[CONTROL_MD_ENABLE_BIT] = md_enable_q;
          end
          REG_STATUS: begin
            mapped = 1'b1;
            read_data[STATUS_INIT_DONE_BIT] = dir_ing_init_done;
            read_data[STATUS_REQ_CREDITS_BIT] = req_credits;
            read_data[STATUS_ACTIVE_LSB+:TRK_CNT_W] = trk_ras_active;
          end
          REG_INJECT: begin
            mapped = 1'b1;
          end
          REG_IRQ_STATUS: begin
            mapped = 1'b1;
            read_data[NUM_ERR_CLS-1:0] = log_valid;
          end
          REG_IRQ_ENABLE: begin
            mapped = 1'b1;
            read_data[NUM_ERR_CLS-1:0] = irq_enable_q;
          end
          default: ;
        endcase
      end
    end
  end

  // Read data and error for the access phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_rdata_q  <= '0;
      apb_slverr_q <= 1'b0;
    end else begin
      apb_rdata_q  <= (apb_capture && !apb_home_pwrite) ? read_data : '0;
      apb_slverr_q <= apb_capture && !mapped;
    end
  end

  assign home_apb_prdata  = apb_rdata_q;
  assign home_apb_pready  = apb_ready_q;
  assign home_apb_pslverr = apb_slverr_q;

  // Write strobes
  assign wr_control       = apb_write && (apb_home_paddr == REG_CONTROL);
  assign wr_inject        = apb_write && (apb_home_paddr == REG_INJECT);
  assign wr_irq_status    = apb_write && (apb_home_paddr == REG_IRQ_STATUS);
  assign wr_irq_enable    = apb_write && (apb_home_paddr == REG_IRQ_ENABLE);

  always_comb begin
    for (int c = 0; c < NUM_ERR_CLS; c++) begin
      wr_err_count[c] = apb_write && (apb_home_paddr[1:0] == 2'b00) && sel_err
          && (sel_err_cls == ERR_CLS_W'(c)) && (sel_err_field == ERR_FIELD_COUNT);
    end
    for (int e = 0; e < NUM_PERF; e++) begin
      wr_evt[e] = apb_write && (apb_home_paddr[1:0] == 2'b00) && sel_evt
          && (sel_evt_idx == EVT_IDX_W'(e));
    end
  end

  assign log_clear = wr_irq_status ? apb_home_pwdata[NUM_ERR_CLS-1:0] : '0;

  // MD enable, set only and absent in SF
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      md_enable_q <= 1'b0;
    end else if (wr_control && apb_home_pwdata[CONTROL_MD_ENABLE_BIT] && (VARIANT == VAR_MD)) begin
      md_enable_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (wr_irq_enable) begin
      irq_enable_q <= apb_home_pwdata[NUM_ERR_CLS-1:0];
    end
  end

  // Injection pulses, one cycle each
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_ce_q <= 1'b0;
      inject_ue_q <= 1'b0;
      inject_buf_q <= 1'b0;
      inject_meta_q <= 1'b0;
      inject_park_q <= 1'b0;
      inject_io_be_q <= 1'b0;
      inject_wq_be_q <= 1'b0;
      inject_commit_q <= 1'b0;
      inject_dmeta_q <= 1'b0;
      inject_wait_q <= 1'b0;
      inject_pwt_meta_q <= 1'b0;
    end else begin
      inject_ce_q <= wr_inject && apb_home_pwdata[INJECT_CE_BIT];
      inject_ue_q <= wr_inject && apb_home_pwdata[INJECT_UE_BIT];
      inject_buf_q <= wr_inject && apb_home_pwdata[INJECT_BUF_BIT];
      inject_meta_q <= (VARIANT == VAR_MD) && wr_inject && apb_home_pwdata[INJECT_META_BIT];
      inject_park_q <= wr_inject && apb_home_pwdata[INJECT_PARK_BIT];
      inject_io_be_q <= wr_inject && apb_home_pwdata[INJECT_IO_BE_BIT];
      inject_wq_be_q <= wr_inject && apb_home_pwdata[INJECT_WQ_BE_BIT];
      inject_commit_q <= (VARIANT == VAR_MD) && wr_inject && apb_home_pwdata[INJECT_COMMIT_BIT];
      inject_dmeta_q <= (VARIANT == VAR_MD) && wr_inject && apb_home_pwdata[INJECT_DMETA_BIT];
      inject_wait_q <= (VARIANT == VAR_MD) && wr_inject && apb_home_pwdata[INJECT_WAIT_BIT];
      inject_pwt_meta_q <= (VARIANT == VAR_MD) && wr_inject && apb_home_pwdata[INJECT_PWT_META_BIT];
    end
  end

  assign cfg.md_enable = md_enable_q;
  assign cfg.inject_ce = inject_ce_q;
  assign cfg.inject_ue = inject_ue_q;
  assign cfg.inject_meta = inject_meta_q;
  assign cfg.inject_park = inject_park_q;
  assign cfg.inject_io_be = inject_io_be_q;
  assign cfg.inject_wq_be = inject_wq_be_q;
  assign cfg.inject_commit = inject_commit_q;
  assign cfg.inject_dmeta = inject_dmeta_q;
  assign cfg.inject_wait = inject_wait_q;
  assign cfg.irq_enable = irq_enable_q;
  assign regs_buf_inject = inject_buf_q;
  assign regs_mem_pwt_inject = inject_pwt_meta_q;

  // Error logs
  wf_ras #(
      .NUM_ERR_SRC(NUM_ERR_SRC),
      .COUNT_W    (ERR_COUNT_W)
  ) u_ras (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ras_err             (ras_err),
      .regs_ras_clear      (log_clear),
      .regs_ras_count_clear(wr_err_count),
      .ras_regs_valid      (log_valid),
      .ras_regs_overflow   (log_overflow),
      .ras_regs_line_addr  (log_line_addr),
      .ras_regs_agent      (log_agent),
      .ras_regs_count      (log_count)
  );

  // Interrupt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(log_valid & irq_enable_q);
    end
  end

  assign home_irq = irq_q;

  // Event counters, a clearing write keeping an event of the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf;
    end
  end

  for (genvar e = 0; e < NUM_PERF; e++) begin : g_evt
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        evt_q[e] <= '0;
      end else if (wr_evt[e]) begin
        evt_q[e] <= EVT_W'(perf_q[e]);
      end else if (perf_q[e]) begin
        evt_q[e] <= evt_q[e] + 1'b1;
      end
    end
  end

endmodule
