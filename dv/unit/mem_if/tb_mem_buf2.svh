// Standalone data buffer: all four clients driven here against a reference array

beat_data_t b2_ref_data        [TRK_ENTRIES] [2];
bit         b2_ref_poison      [TRK_ENTRIES] [2];
beat_be_t   b2_ref_bad         [TRK_ENTRIES] [2];
int         b2_exp_err_events;
int         b2_seen_err_events;
int         b2_fires           [          4];
int         b2_offers          [          4];

// Read checks due at the next edge
bit         b2_chk_valid       [          2];
trk_id_t    b2_chk_slot        [          2];
logic       b2_chk_beat        [          2];
beat_data_t b2_chk_data        [          2];
bit         b2_chk_poison      [          2];
bit         b2_chk_parity      [          2];

always @(posedge clk) begin
  if (rst_n && b2_ras_err.hit[ERR_BUF_PAR]) begin
    b2_seen_err_events++;
  end
  if (rst_n && b2_mem_ras_err.hit[ERR_BUF_PAR]) begin
    b2_seen_err_events++;
  end
end

function automatic void b2_reset_ref();
  for (int s = 0; s < TRK_ENTRIES; s++) begin
    for (int b = 0; b < 2; b++) begin
      b2_ref_data[s][b]   = '0;
      b2_ref_poison[s][b] = 0;
      b2_ref_bad[s][b]    = '0;
    end
  end
  b2_chk_valid[0] = 0;
  b2_chk_valid[1] = 0;
  b2_exp_err_events = 0;
  b2_seen_err_events = 0;
  for (int c = 0; c < 4; c++) b2_fires[c] = 0;
  for (int c = 0; c < 4; c++) b2_offers[c] = 0;
endfunction

function automatic void b2_ref_write(buf_wr_t wr);
  for (int i = 0; i < BE_W; i++) begin
    if (wr.be[i]) begin
      b2_ref_data[wr.slot][wr.beat][8*i+:8] = wr.data[8*i+:8];
      b2_ref_bad[wr.slot][wr.beat][i] = 1'b0;
    end
  end
  if (wr.poison && wr.be != '0) begin
    b2_ref_poison[wr.slot][wr.beat] = 1;
  end else if (!wr.poison && wr.be == '1) begin
    b2_ref_poison[wr.slot][wr.beat] = 0;
  end
endfunction

function automatic void b2_idle_inputs();
  b2_mem_wr_valid <= 1'b0;
  b2_ing_wr_valid <= 1'b0;
  b2_egr_rd_valid <= 1'b0;
  b2_mem_rd_valid <= 1'b0;
endfunction

// One clock: settle what was offered before the edge, then offer the next requests
task automatic b2_cycle(bit mw_v, buf_wr_t mw, bit iw_v, buf_wr_t iw, bit er_v, buf_rd_t er,
                        bit mr_v, buf_rd_t mr, output bit fired[4]);
  int poisoned_reads;
  @(posedge clk);
  fired[0] = b2_mem_wr_valid && b2_mem_wr_ready;
  fired[1] = b2_ing_wr_valid && b2_ing_wr_ready;
  fired[2] = b2_egr_rd_valid && b2_egr_rd_ready;
  fired[3] = b2_mem_rd_valid && b2_mem_rd_ready;
  for (int c = 0; c < 4; c++) b2_fires[c] += int'(fired[c]);

  // Data of last cycle's reads
  poisoned_reads = 0;
  for (int p = 0; p < 2; p++) begin
    if (b2_chk_valid[p]) begin
      buf_rdata_t got;
      got = (p == 0) ? b2_egr_rdata : b2_mem_rdata;
      check(got.poison == b2_chk_poison[p], $sformatf(
            "buffer %s read slot %0d beat %0d poison %0d expected %0d",
            p == 0 ? "egr" : "mem",
            b2_chk_slot[p],
            b2_chk_beat[p],
            got.poison,
            b2_chk_poison[p]
            ));
      check(got.data == b2_chk_data[p], $sformatf(
            "buffer %s read slot %0d beat %0d data",
            p == 0 ? "egr" : "mem",
            b2_chk_slot[p],
            b2_chk_beat[p]
            ));
      // Only parity errors are logged here, stored poison was logged where it arose
      poisoned_reads += int'(b2_chk_parity[p]);
    end
  end
  if (poisoned_reads > 0) b2_exp_err_events++;

  // Reads see the array before this edge's writes
  b2_chk_valid[0] = fired[2];
  b2_chk_valid[1] = fired[3];
  if (fired[2]) begin
    b2_chk_slot[0] = b2_egr_rd.slot;
    b2_chk_beat[0] = b2_egr_rd.beat;
    b2_chk_data[0] = b2_ref_data[b2_egr_rd.slot][b2_egr_rd.beat];
    b2_chk_parity[0] = (b2_ref_bad[b2_egr_rd.slot][b2_egr_rd.beat] != '0);
    b2_chk_poison[0] = b2_ref_poison[b2_egr_rd.slot][b2_egr_rd.beat] || b2_chk_parity[0];
  end
  if (fired[3]) begin
    b2_chk_slot[1] = b2_mem_rd.slot;
    b2_chk_beat[1] = b2_mem_rd.beat;
    b2_chk_data[1] = b2_ref_data[b2_mem_rd.slot][b2_mem_rd.beat];
    b2_chk_parity[1] = (b2_ref_bad[b2_mem_rd.slot][b2_mem_rd.beat] != '0);
    b2_chk_poison[1] = b2_ref_poison[b2_mem_rd.slot][b2_mem_rd.beat] || b2_chk_parity[1];
  end
  if (fired[0]) b2_ref_write(b2_mem_wr);
  if (fired[1]) b2_ref_write(b2_ing_wr);

  b2_offers[0] += int'(mw_v);
  b2_offers[1] += int'(iw_v);
  b2_offers[2] += int'(er_v);
  b2_offers[3] += int'(mr_v);
  b2_mem_wr_valid <= mw_v;
  b2_mem_wr       <= mw;
  b2_ing_wr_valid <= iw_v;
  b2_ing_wr       <= iw;
  b2_egr_rd_valid <= er_v;
  b2_egr_rd       <= er;
  b2_mem_rd_valid <= mr_v;
  b2_mem_rd       <= mr;
endtask

task automatic b2_idle(int n);
  bit fired[4];
  repeat (n) b2_cycle(0, '0, 0, '0, 0, '0, 0, '0, fired);
endtask

// Flip one stored bit of a slot beat in the register file model: bits 0-255 are data,
// 256-287 the byte parity
task automatic b2_flip(trk_id_t slot, logic beat, int bit_pos);
  int bank;
  int row;
  int rf;
  int rf_bit;
  // Step past this edge's writes so the flip is not overwritten
  #1ns;
  bank   = {beat, slot[0]};
  row    = slot[TRK_ID_W-1:1];
  rf     = bit_pos / 64;
  rf_bit = bit_pos % 64;
  case ({
    bank[1:0], rf[2:0]
  })
    {2'd0, 3'd0} : u_buf2.g_bank[0].u_bank.g_rf[0].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd0, 3'd1} : u_buf2.g_bank[0].u_bank.g_rf[1].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd0, 3'd2} : u_buf2.g_bank[0].u_bank.g_rf[2].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd0, 3'd3} : u_buf2.g_bank[0].u_bank.g_rf[3].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd0, 3'd4} : u_buf2.g_bank[0].u_bank.g_rf[4].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd1, 3'd0} : u_buf2.g_bank[1].u_bank.g_rf[0].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd1, 3'd1} : u_buf2.g_bank[1].u_bank.g_rf[1].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd1, 3'd2} : u_buf2.g_bank[1].u_bank.g_rf[2].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd1, 3'd3} : u_buf2.g_bank[1].u_bank.g_rf[3].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd1, 3'd4} : u_buf2.g_bank[1].u_bank.g_rf[4].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd2, 3'd0} : u_buf2.g_bank[2].u_bank.g_rf[0].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd2, 3'd1} : u_buf2.g_bank[2].u_bank.g_rf[1].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd2, 3'd2} : u_buf2.g_bank[2].u_bank.g_rf[2].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd2, 3'd3} : u_buf2.g_bank[2].u_bank.g_rf[3].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd2, 3'd4} : u_buf2.g_bank[2].u_bank.g_rf[4].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd3, 3'd0} : u_buf2.g_bank[3].u_bank.g_rf[0].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd3, 3'd1} : u_buf2.g_bank[3].u_bank.g_rf[1].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd3, 3'd2} : u_buf2.g_bank[3].u_bank.g_rf[2].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd3, 3'd3} : u_buf2.g_bank[3].u_bank.g_rf[3].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    {2'd3, 3'd4} : u_buf2.g_bank[3].u_bank.g_rf[4].u_rf.mem_q[row][rf_bit] ^= 1'b1;
    default: ;
  endcase
  if (bit_pos < DATA_W) begin
    b2_ref_data[slot][beat][bit_pos]  = !b2_ref_data[slot][beat][bit_pos];
    b2_ref_bad[slot][beat][bit_pos/8] = !b2_ref_bad[slot][beat][bit_pos/8];
  end else begin
    b2_ref_bad[slot][beat][bit_pos-DATA_W] = !b2_ref_bad[slot][beat][bit_pos-DATA_W];
  end
endtask

function automatic buf_wr_t b2_rand_wr(trk_id_t slot, logic beat);
  buf_wr_t wr;
  int kind;
  wr.slot = slot;
  wr.beat = beat;
  wr.data = rand_beat();
  kind = $urandom_range(99);
  wr.be = (kind < 35) ? '1 : (kind < 40) ? '0 : beat_be_t'($urandom);
  wr.poison = ($urandom_range(99) < 12);
  return wr;
endfunction

// Sweep after reset leaves every slot zero and clean
task automatic test_buf_init();
  bit fired[4];
  int s;
  int b;
  b2_reset_ref();
  while (!b2_egr_rd_ready) b2_idle(1);
  for (int i = 0; i < TRK_ENTRIES * 2; i += 2) begin
    buf_rd_t er;
    buf_rd_t mr;
    er = '{slot: trk_id_t'(i / 2), beat: 1'b0};
    mr = '{slot: trk_id_t'(i / 2), beat: 1'b1};
    b2_cycle(0, '0, 0, '0, 1, er, 1, mr, fired);
  end
  b2_idle(3);
  check(b2_fires[2] == TRK_ENTRIES && b2_fires[3] == TRK_ENTRIES,
        "buffer: every slot read once after the sweep");
  check(b2_seen_err_events == 0, "buffer: no parity error after the sweep");
endtask

// Random masked writes and reads on every client
task automatic test_buf_random(int cycles, int slots);
  bit fired[4];
  trk_id_t pool[$];
  for (int i = 0; i < slots; i++) pool.push_back(trk_id_t'($urandom));
  for (int n = 0; n < cycles; n++) begin
    buf_wr_t mw;
    buf_wr_t iw;
    buf_rd_t er;
    buf_rd_t mr;
    bit mw_v;
    bit iw_v;
    bit er_v;
    bit mr_v;
    mw   = b2_rand_wr(pool[$urandom_range(slots-1)], 1'($urandom));
    iw   = b2_rand_wr(pool[$urandom_range(slots-1)], 1'($urandom));
    er   = '{slot: pool[$urandom_range(slots-1)], beat: 1'($urandom)};
    mr   = '{slot: pool[$urandom_range(slots-1)], beat: 1'($urandom)};
    mw_v = ($urandom_range(99) < 60);
    iw_v = ($urandom_range(99) < 60);
    er_v = ($urandom_range(99) < 60);
    mr_v = ($urandom_range(99) < 60);
    // Never read a slot beat that is offered for writing in the same cycle
    if (iw_v && mw_v && iw.slot == mw.slot && iw.beat == mw.beat) iw_v = 0;
    if ((mw_v && er.slot == mw.slot && er.beat == mw.beat) ||
        (iw_v && er.slot == iw.slot && er.beat == iw.beat)) begin
      er_v = 0;
    end
    if ((mw_v && mr.slot == mw.slot && mr.beat == mw.beat) ||
        (iw_v && mr.slot == iw.slot && mr.beat == iw.beat)) begin
      mr_v = 0;
    end
    if ($urandom_range(999) < 5) begin
      b2_cycle(0, '0, 0, '0, 0, '0, 0, '0, fired);
      b2_cycle(0, '0, 0, '0, 0, '0, 0, '0, fired);
      b2_flip(pool[$urandom_range(slots-1)], 1'($urandom), $urandom_range(287));
    end
    b2_cycle(mw_v, mw, iw_v, iw, er_v, er, mr_v, mr, fired);
  end
  b2_idle(4);
  // The log counter runs on the same edge, so look just after it
  #1ns;
  check(b2_seen_err_events == b2_exp_err_events, $sformatf(
        "buffer random: %0d parity logs, expected %0d", b2_seen_err_events, b2_exp_err_events));
endtask

// Every client on one bank: R data always takes its bank and inbound DAT yields, while the two
// readers alternate and each gets half the cycles. Only the first DAT offer finds the bank free,
// because every later cycle writes the R beat taken the cycle before.
task automatic test_buf_conflict();
  bit fired[4];
  int start[4];
  for (int c = 0; c < 4; c++) start[c] = b2_fires[c];
  for (int n = 0; n < 200; n++) begin
    buf_wr_t mw;
    buf_wr_t iw;
    mw = b2_rand_wr(trk_id_t'(2 * (n % 8) + 16), 1'b1);
    iw = b2_rand_wr(trk_id_t'(2 * (n % 8) + 32), 1'b1);
    b2_cycle(1, mw, 1, iw, 1, '{slot: trk_id_t'(2 * (n % 8) + 64), beat: 1'b1}, 1,
             '{slot: trk_id_t'(2 * (n % 8) + 96), beat: 1'b1}, fired);
  end
  b2_idle(4);
  check((b2_fires[0] - start[0]) == 200, $sformatf(
        "buffer conflict: R data served %0d of 200 cycles", b2_fires[0] - start[0]));
  check((b2_fires[1] - start[1]) == 1, $sformatf(
        "buffer conflict: inbound DAT served %0d of 200 cycles against R data", b2_fires[1] - start[1]));
  for (int c = 2; c < 4; c++) begin
    check((b2_fires[c] - start[c]) >= 99 && (b2_fires[c] - start[c]) <= 101, $sformatf(
          "buffer conflict: client %0d served %0d of 200 cycles", c, b2_fires[c] - start[c]));
  end
endtask

// Poison flag rules and parity errors on one slot beat. An R write reaches its bank in the
// cycle after it is taken and the beat cannot be read in that cycle, so its read waits one more.
task automatic test_buf_poison_parity();
  bit fired[4];
  buf_wr_t wr;
  buf_rd_t rd;
  int events;
  trk_id_t slot;
  int offers[4];
  int fires[4];
  for (int c = 0; c < 4; c++) begin
    offers[c] = b2_offers[c];
    fires[c]  = b2_fires[c];
  end
  slot = 7'd45;
  rd   = '{slot: slot, beat: 1'b1};
  wr   = '{slot: slot, beat: 1'b1, be: '1, poison: 1'b0, data: rand_beat()};

  // Full clean write, then a poisoned write of some bytes
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  wr.be = 32'h0000_00f0;
  wr.poison = 1'b1;
  wr.data = rand_beat();
  b2_cycle(0, '0, 1, wr, 0, '0, 0, '0, fired);
  b2_cycle(0, '0, 0, '0, 0, '0, 1, rd, fired);

  // A clean partial write keeps the poison, a full clean write clears it
  wr.be = 32'h0f00_0000;
  wr.poison = 1'b0;
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  wr.be = '1;
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);

  // A poisoned write with no byte enabled changes nothing
  wr.be = '0;
  wr.poison = 1'b1;
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  b2_idle(3);
  check(!b2_ref_poison[slot][1], "buffer poison: empty poisoned write leaves the beat clean");

  // A flipped data bit poisons every read of the beat and logs each read once
  events = b2_seen_err_events;
  b2_flip(slot, 1'b1, 77);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  b2_idle(3);
  #1ns;
  check(b2_seen_err_events == events + 1, "buffer parity: one log for one bad read");
  b2_cycle(0, '0, 0, '0, 1, rd, 1, '{slot: slot, beat: 1'b0}, fired);
  b2_idle(3);
  #1ns;
  check(b2_seen_err_events == events + 2, "buffer parity: second read logs again");

  // The log carries the slot and beat
  b2_cycle(0, '0, 0, '0, 0, '0, 1, rd, fired);
  b2_idle(2);
  @(posedge clk);
  // memory-side reads report on a port of their own
  check(b2_mem_ras_err.hit[ERR_BUF_PAR] && b2_mem_ras_err.line_addr == line_addr_t'({slot, 1'b1}),
        $sformatf("buffer parity: log names slot and beat (%h)", b2_mem_ras_err.line_addr));
  @(posedge clk);
  check(b2_mem_ras_err.hit == '0, "buffer parity: log lasts one cycle");
  b2_idle(2);

  // Rewriting other bytes keeps the error, rewriting the bad byte repairs it
  wr = '{slot: slot, beat: 1'b1, be: 32'h0000_0008, poison: 1'b0, data: rand_beat()};
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  wr.be = 32'h0000_0200;
  b2_cycle(0, '0, 1, wr, 0, '0, 0, '0, fired);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);

  // A flipped parity bit, repaired by a full write
  b2_flip(slot, 1'b1, DATA_W + 20);
  b2_cycle(0, '0, 0, '0, 0, '0, 1, rd, fired);
  wr.be = '1;
  b2_cycle(1, wr, 0, '0, 0, '0, 0, '0, fired);
  b2_idle(1);
  b2_cycle(0, '0, 0, '0, 1, rd, 0, '0, fired);
  b2_idle(4);
  #1ns;
  check(b2_seen_err_events == b2_exp_err_events, $sformatf(
        "buffer poison: %0d parity logs, expected %0d", b2_seen_err_events, b2_exp_err_events));
  for (int c = 2; c < 4; c++) begin
    check((b2_fires[c] - fires[c]) == (b2_offers[c] - offers[c]), $sformatf(
          "buffer poison: client %0d took %0d of %0d reads",
          c,
          b2_fires[c] - fires[c],
          b2_offers[c] - offers[c]
          ));
  end
endtask
