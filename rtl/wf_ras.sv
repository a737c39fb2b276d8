// Error logs and counts, one per error class.
// Events from every unit are registered once, then each class keeps the first event after a
// clear (line address and agent), an overflow bit for any later one and a saturating count.
// When several units report one class in the same cycle the lowest source index is logged.
module wf_ras
  import wf_pkg::*;
#(
    parameter int unsigned NUM_ERR_SRC = 9,
    parameter int unsigned COUNT_W = 16
) (
    input logic clk,
    input logic rst_n,

    input err_evt_t [NUM_ERR_SRC-1:0] ras_err,

    input logic [NUM_ERR_CLS-1:0] regs_ras_clear,
    input logic [NUM_ERR_CLS-1:0] regs_ras_count_clear,

    output logic       [NUM_ERR_CLS-1:0]              ras_regs_valid,
    output logic       [NUM_ERR_CLS-1:0]              ras_regs_overflow,
    output line_addr_t [NUM_ERR_CLS-1:0]              ras_regs_line_addr,
    output agent_id_t  [NUM_ERR_CLS-1:0]              ras_regs_agent,
    output logic       [NUM_ERR_CLS-1:0][COUNT_W-1:0] ras_regs_count
);

  localparam int unsigned SRC_CNT_W = $clog2(NUM_ERR_SRC + 1);

  err_evt_t [NUM_ERR_SRC-1:0] err_q;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= ras_err;
    end
  end

  for (genvar c = 0; c < NUM_ERR_CLS; c++) begin : g_class
    logic       [NUM_ERR_SRC-1:0] hit;
    logic                         hit_any;
    logic                         hit_multi;
    logic       [  SRC_CNT_W-1:0] hit_count;
    line_addr_t                   first_line_addr;
    agent_id_t                    first_agent;
    logic                         log_load;
    logic       [      COUNT_W:0] count_sum;
    logic       [    COUNT_W-1:0] count_next;

    logic                         valid_q;
    logic                         overflow_q;
    line_addr_t                   line_addr_q;
    agent_id_t                    agent_q;
    logic       [    COUNT_W-1:0] count_q;

    // Sources hitting this class
    always_comb begin
      hit_count = '0;
      for (int s = 0; s < NUM_ERR_SRC; s++) begin
        hit[s]    = err_q[s].hit[c];
        hit_count = hit_count + SRC_CNT_W'(hit[s]);
      end
    end

    assign hit_any   = |hit;
    assign hit_multi = (hit_count > SRC_CNT_W'(1));

    // Lowest source first
    always_comb begin
      first_line_addr = '0;
      first_agent     = '0;
      for (int s = NUM_ERR_SRC - 1; s >= 0; s--) begin
        if (hit[s]) begin
          first_line_addr = err_q[s].line_addr;
          first_agent     = err_q[s].agent;
        end
      end
    end

    // A clear in the same cycle as an event takes effect first, so the event opens a new log
    assign log_load = hit_any && (!valid_q || regs_ras_clear[c]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q    <= 1'b0;
        overflow_q <= 1'b0;
      end else if (regs_ras_clear[c] || hit_any) begin
        valid_q <= hit_any || (valid_q && !regs_ras_clear[c]);
        if (!valid_q || regs_ras_clear[c]) begin
          overflow_q <= hit_multi;
        end else begin
          overflow_q <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        line_addr_q <= '0;
        agent_q     <= '0;
      end else if (log_load) begin
        line_addr_q <= first_line_addr;
        agent_q     <= first_agent;
      end
    end

    // Saturating count
    assign count_sum  = {1'b0, count_q} + (COUNT_W + 1)'(hit_count);
    assign count_next = count_sum[COUNT_W] ? '1 : count_sum[COUNT_W-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (regs_ras_count_clear[c]) begin
        count_q <= COUNT_W'(hit_count);
      end else if (hit_any) begin
        count_q <= count_next;
      end
    end

    assign ras_regs_valid[c]     = valid_q;
    assign ras_regs_overflow[c]  = overflow_q;
    assign ras_regs_line_addr[c] = line_addr_q;
    assign ras_regs_agent[c]     = agent_q;
    assign ras_regs_count[c]     = count_q;
  end

endmodule
