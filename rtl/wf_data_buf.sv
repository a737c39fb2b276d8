// Line data buffer: 128 slots of two beats in four banks selected by beat and slot parity.
// Every bank takes one write and one read per cycle. A memory-side write waits one cycle in a
// stage before its bank write, and inbound DAT is told which banks the stage leaves so that it
// can write a beat that fits. The two read clients that meet in a bank take turns by a per-bank
// round-robin bit. Read data follows acceptance by one cycle and is poisoned when the beat was
// stored poisoned or fails its byte parity, and a slot's poison is cleared when the tracker
// allocates the slot. After reset we sweep every row to zero with good parity.
module wf_data_buf
  import wf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Tied off where a testbench has no tracker or registers
    input logic    trk_buf_alloc_valid = 1'b0,
    input trk_id_t trk_buf_alloc_id = '0,
    input logic    regs_buf_inject = 1'b0,
    input logic    io_buf_poison_valid = 1'b0,
    input trk_id_t io_buf_poison_slot = '0,

    input  logic    mem_buf_wr_valid,
    input  buf_wr_t mem_buf_wr,
    output logic    buf_mem_wr_ready,
    input  logic    ing_buf_wr_valid,
    input  buf_wr_t ing_buf_wr,
    output logic    buf_ing_wr_ready,
    output logic    [BUF_BANKS-1:0] buf_ing_bank_free,

    input  logic       egr_buf_rd_valid,
    input  buf_rd_t    egr_buf_rd,
    output logic       buf_egr_rd_ready,
    output buf_rdata_t buf_egr_rdata,
    input  logic       mem_buf_rd_valid,
    input  buf_rd_t    mem_buf_rd,
    output logic       buf_mem_rd_ready,
    output buf_rdata_t buf_mem_rdata,

    output err_evt_t buf_ras_err,
    output err_evt_t buf_mem_ras_err
);

  localparam int unsigned BANKS = BUF_BANKS;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned ROW_W = TRK_ID_W - 1;
  localparam int unsigned ROWS = TRK_ENTRIES / 2;
  localparam int unsigned SLOT_BEATS = TRK_ENTRIES * BEATS;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ROW_W-1:0] row_t;

  typedef struct packed {
    buf_rd_t    addr;
    beat_be_t   be;
    logic       flip;
    beat_data_t data;
  } stage_t;

  // Poison changes only on a poisoned write with some byte or a clean write of every byte
  function automatic logic poison_update(logic poison, beat_be_t be);
    return poison ? (be != '0) : (be == '1);
  endfunction

  logic                        init_done_q;
  row_t                        init_row_q;

  bank_t                       ing_wr_bank;
  logic                        mem_wr_fire;
  logic                        ing_wr_fire;
  logic                        ing_same_beat;

  logic                        stage_valid_q;
  stage_t                      stage_q;
  stage_t                      stage_d;
  bank_t                       stage_bank;

  bank_t                       egr_rd_bank;
  bank_t                       mem_rd_bank;
  logic                        egr_rd_hit;
  logic                        mem_rd_hit;
  logic                        rd_conflict;
  logic                        egr_rd_fire;
  logic                        mem_rd_fire;
  logic       [     BANKS-1:0] rd_mem_first_q;

  logic       [     BANKS-1:0] bank_wr_en;
  row_t                        bank_wr_row      [BANKS];
  beat_data_t                  bank_wr_data     [BANKS];
  beat_be_t                    bank_wr_be       [BANKS];
  logic       [     BANKS-1:0] bank_rd_en;
  row_t                        bank_rd_row      [BANKS];
  beat_data_t                  bank_rd_data     [BANKS];
  logic       [     BANKS-1:0] bank_par_err;

  logic                        mem_poison_write;
  logic                        ing_poison_write;
  logic       [SLOT_BEATS-1:0] poison_q;
  logic       [SLOT_BEATS-1:0] poison_en;
  logic       [SLOT_BEATS-1:0] poison_d;

  logic                        inject_q;
  logic                        inject_ing_ok;
  logic                        inject_mem_ok;
  logic                        inject_take;
  logic                        inject_ing;
  logic                        inject_mem;
  logic       [     BANKS-1:0] bank_wr_flip;

  logic                        egr_rd_valid_q;
  bank_t                       egr_rd_bank_q;
  logic                        egr_rd_poison_q;
  buf_rd_t                     egr_rd_addr_q;
  logic                        mem_rd_valid_q;
  bank_t                       mem_rd_bank_q;
  logic                        mem_rd_poison_q;
  buf_rd_t                     mem_rd_addr_q;

  logic                        egr_bad;
  logic                        mem_bad;
  err_evt_t                    egr_err_q;
  err_evt_t                    mem_err_q;

  // Reset sweep
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
      init_row_q  <= '0;
    end else if (!init_done_q) begin
      init_row_q  <= init_row_q + 1'b1;
      init_done_q <= (init_row_q == row_t'(ROWS - 1));
    end
  end

  // Write arbitration
  // R must never wait, because RREADY backpressure costs read bandwidth, so the stage takes every
  // memory-side write and inbound DAT takes whatever bank the stage leaves. The free-bank flags
  // come from flops only, so the sink's pick does not wait for the memory interface.
  assign stage_bank  = {stage_q.addr.beat, stage_q.addr.slot[0]};
  assign ing_wr_bank = {ing_buf_wr.beat, ing_buf_wr.slot[0]};

  always_comb begin
    buf_ing_bank_free = {BANKS{init_done_q}};
    if (stage_valid_q) begin
      buf_ing_bank_free[stage_bank] = 1'b0;
    end
  end

  assign buf_mem_wr_ready = init_done_q;
  assign buf_ing_wr_ready = buf_ing_bank_free[ing_wr_bank];
  assign mem_wr_fire = mem_buf_wr_valid && buf_mem_wr_ready;
  assign ing_wr_fire = ing_buf_wr_valid && buf_ing_wr_ready;

  // Memory-side write stage
  // Inbound DAT can write a beat in the cycle that R's write of the same beat enters the stage.
  // The DAT write counts as the later one, as when it had to wait for R's bank, so the staged
  // write leaves the bytes it enables alone.
  assign ing_same_beat = ing_wr_fire && (ing_buf_wr.slot == mem_buf_wr.slot) &&
      (ing_buf_wr.beat == mem_buf_wr.beat);

  always_comb begin
    stage_d.addr.slot = mem_buf_wr.slot;
    stage_d.addr.beat = mem_buf_wr.beat;
    stage_d.be        = mem_buf_wr.be & ~(ing_same_beat ? ing_buf_wr.be : '0);
    stage_d.flip      = inject_mem;
    stage_d.data      = mem_buf_wr.data;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= mem_wr_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_wr_fire) begin
      stage_q <= stage_d;
    end
  end

  // Read arbitration
  // A read of the beat in the stage is refused for the cycle, because its bank still holds the
  // old bytes. Both readers already retry a refused read, and forwarding would need a second
  // copy of the staged beat and a byte merge on the read data path. Such a read takes no part
  // in the bank's turns.
  assign egr_rd_bank = {egr_buf_rd.beat, egr_buf_rd.slot[0]};
  assign mem_rd_bank = {mem_buf_rd.beat, mem_buf_rd.slot[0]};
  assign egr_rd_hit = stage_valid_q && (egr_buf_rd == stage_q.addr);
  assign mem_rd_hit = stage_valid_q && (mem_buf_rd == stage_q.addr);
  assign rd_conflict = init_done_q && egr_buf_rd_valid && mem_buf_rd_valid && !egr_rd_hit &&
      !mem_rd_hit && (egr_rd_bank == mem_rd_bank);

  assign buf_egr_rd_ready = init_done_q && !egr_rd_hit &&
      !(rd_conflict && rd_mem_first_q[egr_rd_bank]);
  assign buf_mem_rd_ready = init_done_q && !mem_rd_hit &&
      !(rd_conflict && !rd_mem_first_q[mem_rd_bank]);
  assign egr_rd_fire = egr_buf_rd_valid && buf_egr_rd_ready;
  assign mem_rd_fire = mem_buf_rd_valid && buf_mem_rd_ready;

  // The loser of a read conflict goes first next time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_mem_first_q <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        if (rd_conflict && (egr_rd_bank == bank_t'(b))) begin
          rd_mem_first_q[b] <= !rd_mem_first_q[b];
        end
      end
    end
  end

  // Parity injection, taken by the next write with an enabled byte, inbound DAT first. The
  // write stores every enabled byte with bad parity, so a read of that beat is poisoned and
  // logged. A memory-side write carries its flip through the stage. The pulse is registered
  // first, so a write in the cycle of the pulse does not take it, and a pulse that meets a take
  // arms one more error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_q <= 1'b0;
    end else begin
      inject_q <= regs_buf_inject;
    end
  end

  assign inject_ing_ok = ing_wr_fire && (ing_buf_wr.be != '0);
  assign inject_mem_ok = mem_wr_fire && (mem_buf_wr.be != '0);

  wf_inject_arm u_inject (
      .clk     (clk),
      .rst_n   (rst_n),
      .inject  (inject_q),
      .eligible(inject_ing_ok || inject_mem_ok),
      .take    (inject_take)
  );

  assign inject_ing = inject_take && inject_ing_ok;
  assign inject_mem = inject_take && !inject_ing_ok;

  // Bank ports
  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_wr_en[b]   = 1'b0;
      bank_wr_row[b]  = init_row_q;
      bank_wr_data[b] = '0;
      bank_wr_be[b]   = '1;
      bank_wr_flip[b] = 1'b0;
      if (!init_done_q) begin
        bank_wr_en[b] = 1'b1;
      end else if (stage_valid_q && (stage_bank == bank_t'(b))) begin
        bank_wr_en[b]   = 1'b1;
        bank_wr_row[b]  = stage_q.addr.slot[TRK_ID_W-1:1];
        bank_wr_data[b] = stage_q.data;
        bank_wr_be[b]   = stage_q.be;
        bank_wr_flip[b] = stage_q.flip;
      end else if (ing_wr_fire && (ing_wr_bank == bank_t'(b))) begin
        bank_wr_en[b]   = 1'b1;
        bank_wr_row[b]  = ing_buf_wr.slot[TRK_ID_W-1:1];
        bank_wr_data[b] = ing_buf_wr.data;
        bank_wr_be[b]   = ing_buf_wr.be;
        bank_wr_flip[b] = inject_ing;
      end

      bank_rd_en[b]  = 1'b0;
      bank_rd_row[b] = mem_buf_rd.slot[TRK_ID_W-1:1];
      if (egr_rd_fire && (egr_rd_bank == bank_t'(b))) begin
        bank_rd_en[b]  = 1'b1;
        bank_rd_row[b] = egr_buf_rd.slot[TRK_ID_W-1:1];
      end else if (mem_rd_fire && (mem_rd_bank == bank_t'(b))) begin
        bank_rd_en[b] = 1'b1;
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    wf_buf_bank u_bank (
        .clk        (clk),
        .wr_en      (bank_wr_en[b]),
        .wr_row     (bank_wr_row[b]),
        .wr_data    (bank_wr_data[b]),
        .wr_be      (bank_wr_be[b]),
        .wr_par_flip(bank_wr_flip[b]),
        .rd_en      (bank_rd_en[b]),
        .rd_row     (bank_rd_row[b]),
        .rd_data    (bank_rd_data[b]),
        .rd_par_err (bank_par_err[b])
    );
  end

  // Poison per slot and beat, indexed {slot, beat}, updated when a write is accepted. Allocation
  // clears a slot, and a write in the same cycle still applies on top of the clear. Inbound DAT
  // applies after R, as in the stage. A partial I/O write whose byte enables failed their check
  // poisons both beats of its slot over anything else.
  assign mem_poison_write = mem_wr_fire && poison_update(mem_buf_wr.poison, mem_buf_wr.be);
  assign ing_poison_write = ing_wr_fire && poison_update(ing_buf_wr.poison, ing_buf_wr.be);

  always_comb begin
    for (int i = 0; i < SLOT_BEATS; i++) begin
      poison_en[i] = trk_buf_alloc_valid && (trk_buf_alloc_id == trk_id_t'(i / BEATS));
      poison_d[i]  = 1'b0;
      if (mem_poison_write && ({mem_buf_wr.slot, mem_buf_wr.beat} == (TRK_ID_W + 1)'(i))) begin
        poison_en[i] = 1'b1;
        poison_d[i]  = mem_buf_wr.poison;
      end
      if (ing_poison_write && ({ing_buf_wr.slot, ing_buf_wr.beat} == (TRK_ID_W + 1)'(i))) begin
        poison_en[i] = 1'b1;
        poison_d[i]  = ing_buf_wr.poison;
      end
      if (io_buf_poison_valid && (io_buf_poison_slot == trk_id_t'(i / BEATS))) begin
        poison_en[i] = 1'b1;
        poison_d[i]  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else begin
      for (int i = 0; i < SLOT_BEATS; i++) begin
        if (poison_en[i]) begin
          poison_q[i] <= poison_d[i];
        end
      end
    end
  end

  // Read stage: poison is sampled with the read so a same-cycle write is not seen, as in the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_rd_valid_q <= 1'b0;
      mem_rd_valid_q <= 1'b0;
    end else begin
      egr_rd_valid_q <= egr_rd_fire;
      mem_rd_valid_q <= mem_rd_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (egr_rd_fire) begin
      egr_rd_bank_q   <= egr_rd_bank;
      egr_rd_poison_q <= poison_q[{egr_buf_rd.slot, egr_buf_rd.beat}];
      egr_rd_addr_q   <= egr_buf_rd;
    end
    if (mem_rd_fire) begin
      mem_rd_bank_q   <= mem_rd_bank;
      mem_rd_poison_q <= poison_q[{mem_buf_rd.slot, mem_buf_rd.beat}];
      mem_rd_addr_q   <= mem_buf_rd;
    end
  end

  assign buf_egr_rdata.data = bank_rd_data[egr_rd_bank_q];
  assign buf_egr_rdata.poison = egr_rd_poison_q || bank_par_err[egr_rd_bank_q];
  assign buf_mem_rdata.data = bank_rd_data[mem_rd_bank_q];
  assign buf_mem_rdata.poison = mem_rd_poison_q || bank_par_err[mem_rd_bank_q];

  // One parity log per bad read. Stored poison was logged where it arose, so only parity
  // errors count here. The two read ports report separately, so two bad reads of one cycle are
  // two errors. The buffer knows no address, so the log's line field carries {slot, beat}.
  assign egr_bad = egr_rd_valid_q && bank_par_err[egr_rd_bank_q];
  assign mem_bad = mem_rd_valid_q && bank_par_err[mem_rd_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_err_q <= '0;
      mem_err_q <= '0;
    end else begin
      egr_err_q.hit <= '0;
      egr_err_q.hit[ERR_BUF_PAR] <= egr_bad;
      if (egr_bad) begin
        egr_err_q.line_addr <= {{(LINE_ADDR_W - TRK_ID_W - 1) {1'b0}}, egr_rd_addr_q};
        egr_err_q.agent     <= HOME_ID;
      end
      mem_err_q.hit <= '0;
      mem_err_q.hit[ERR_BUF_PAR] <= mem_bad;
      if (mem_bad) begin
        mem_err_q.line_addr <= {{(LINE_ADDR_W - TRK_ID_W - 1) {1'b0}}, mem_rd_addr_q};
        mem_err_q.agent     <= HOME_ID;
      end
    end
  end

  assign buf_ras_err     = egr_err_q;
  assign buf_mem_ras_err = mem_err_q;

endmodule
