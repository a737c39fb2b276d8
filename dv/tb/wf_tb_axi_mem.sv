// AXI4 slave memory with random latency, backpressure and error injection
module wf_tb_axi_mem
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    home_axi_arvalid,
    output logic                    axi_home_arready,
    input  logic [    AXI_ID_W-1:0] home_axi_arid,
    input  logic [  AXI_ADDR_W-1:0] home_axi_araddr,
    input  logic [             7:0] home_axi_arlen,
    input  logic [             2:0] home_axi_arsize,
    input  logic [             1:0] home_axi_arburst,
    input  logic [             3:0] home_axi_arcache,
    input  logic [             2:0] home_axi_arprot,
    output logic                    axi_home_rvalid,
    input  logic                    home_axi_rready,
    output logic [    AXI_ID_W-1:0] axi_home_rid,
    output logic [  AXI_DATA_W-1:0] axi_home_rdata,
    output logic [             1:0] axi_home_rresp,
    output logic                    axi_home_rlast,
    output logic [ AXI_RUSER_W-1:0] axi_home_ruser,
    input  logic                    home_axi_awvalid,
    output logic                    axi_home_awready,
    input  logic [    AXI_ID_W-1:0] home_axi_awid,
    input  logic [  AXI_ADDR_W-1:0] home_axi_awaddr,
    input  logic [             7:0] home_axi_awlen,
    input  logic [             2:0] home_axi_awsize,
    input  logic [             1:0] home_axi_awburst,
    input  logic [             3:0] home_axi_awcache,
    input  logic [             2:0] home_axi_awprot,
    input  logic [AXI_AWUSER_W-1:0] home_axi_awuser,
    input  logic                    home_axi_wvalid,
    output logic                    axi_home_wready,
    input  logic [  AXI_DATA_W-1:0] home_axi_wdata,
    input  logic [  AXI_STRB_W-1:0] home_axi_wstrb,
    input  logic                    home_axi_wlast,
    input  logic [ AXI_WUSER_W-1:0] home_axi_wuser,
    output logic                    axi_home_bvalid,
    input  logic                    home_axi_bready,
    output logic [    AXI_ID_W-1:0] axi_home_bid,
    output logic [             1:0] axi_home_bresp
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line_addr;
    int                  beats;
    longint              ready;
    line_data_t          data;
    logic [META_W-1:0]   meta;
    logic [1:0]          poison;
    logic [1:0]          resp;
    logic [1:0]          err_beats;
    // answered with the new contents once the overlapping write is applied
    bit                  take_new;
    // cycles with RVALID low between two beats
    int                  gap;
  } rd_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line_addr;
    int                  beats;
    logic [META_W-1:0]   user;
  } aw_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
    logic                  poison;
  } w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line_addr;
    longint              ready;
    logic [1:0]          resp;
    bit                  held;
  } b_t;

  rd_t reads[$];
  aw_t aws[$];
  w_t ws[$];
  b_t bs[$];
  int write_pending[line_addr_t];

  // A line's contents from before its outstanding write, and whether that write is applied yet
  typedef struct {
    line_data_t        data;
    logic [META_W-1:0] meta;
    logic [1:0]        poison;
    bit                applied;
  } old_line_t;
  old_line_t old_lines[line_addr_t];
  longint reads_over_write;
  int out_cycles = 0;
  int rready_low = 0;
  localparam int RREADY_LOW_MAX = 200;
  bit read_ids[int];
  bit write_ids[int];
  logic [1:0] poison_store[line_addr_t];

  bit arready_q, awready_q, wready_q;
  bit  r_busy;
  rd_t r_cur;
  int  r_beat;
  int  r_gap;
  bit  b_busy;
  b_t  b_cur;

  // Error injection for chosen lines, one shot each: a whole read, the beats of a read named by a
  // mask (bit 0 the first beat), or a write
  bit  rerr_lines[line_addr_t];
  logic [1:0] rerr_beats[line_addr_t];
  bit  berr_lines[line_addr_t];
  // further error responses for a line in berr_lines before it is cleared
  int  berr_repeat[line_addr_t];
  // lines whose writes keep the older metadata when they get an error response (data is written)
  bit  berr_keep_meta[line_addr_t];

  // Timing set by a test: the latency of the next read of a line, and B of every metadata-only
  // write held back until the test releases it
  int  read_latency_next[line_addr_t];
  bit  b_hold_meta;
  // RVALID held low for this many cycles after each beat but the last of a line's next read
  int  r_gap_next[line_addr_t];

  // Statistics
  longint ar_count, aw_count, r_beats;
  int reads_open, reads_open_max;
  longint first_ar_cycle[line_addr_t];

  function automatic longint latency();
    if (knob_axi_fixed_lat > 0) return longint'(knob_axi_fixed_lat);
    return longint'($urandom_range(knob_axi_lat_max, knob_axi_lat_min));
  endfunction

  function automatic void reset_model();
    // MD memory is zeroed with the slice's reset, so its metadata reads as state I again
    meta_store.delete();
    reads.delete();
    aws.delete();
    ws.delete();
    bs.delete();
    write_pending.delete();
    old_lines.delete();
    read_ids.delete();
    write_ids.delete();
    r_busy = 0;
    r_gap = 0;
    b_busy = 0;
    read_latency_next.delete();
    r_gap_next.delete();
    b_hold_meta = 0;
    arready_q = 1;
    awready_q = 1;
    wready_q = 1;
    reads_open = 0;
  endfunction

  initial begin
    reset_model();
    ar_count = 0;
    aw_count = 0;
    r_beats = 0;
    reads_open_max = 0;
    reads_over_write = 0;
  end

  function automatic logic [1:0] poison_of(line_addr_t line_addr);
    return poison_store.exists(line_addr) ? poison_store[line_addr] : '0;
  endfunction

  function automatic logic [META_W-1:0] meta_of(line_addr_t line_addr);
    return meta_store.exists(line_addr) ? meta_store[line_addr] : '0;
  endfunction

  // Write whose address and both beats are in
  function automatic void apply_write();
    aw_t aw;
    w_t w0, w1;
    line_data_t data;
    logic [1:0] wuser_beats;
    logic [1:0] strobes;
    b_t b;
    if (aws.size() == 0 || ws.size() < aws[0].beats) return;
    aw   = aws.pop_front();
    data = mem_read(aw.line_addr);
    if (aw.beats == 1) tb_check(ws[0].strb == '0, "axi: metadata-only write with strobes");
    wuser_beats = '0;
    strobes = '0;
    for (int beat = 0; beat < aw.beats; beat++) begin
      w0 = ws.pop_front();
      if (beat < 2) begin
        wuser_beats[beat] = w0.poison;
        strobes[beat] = w0.strb != '0;
      end
      tb_check(w0.last == (beat == aw.beats - 1), $sformatf(
               "axi: WLAST %0d on beat %0d of a %0d-beat write", w0.last, beat, aw.beats));
      for (int i = 0; i < AXI_STRB_W; i++)
      if (w0.strb[i] && beat < 2) data[beat*DATA_W+i*8+:8] = w0.data[i*8+:8];
      if (beat < 2 && w0.strb != '0) begin
        if (!poison_store.exists(aw.line_addr)) poison_store[aw.line_addr] = '0;
        poison_store[aw.line_addr][beat] = w0.poison;
      end
    end
    b.resp = AXI_RESP_OKAY;
    if (berr_lines.exists(aw.line_addr)) begin
      b.resp = AXI_RESP_SLVERR;
      if (berr_repeat.exists(aw.line_addr) && berr_repeat[aw.line_addr] > 0)
        berr_repeat[aw.line_addr]--;
      else berr_lines.delete(aw.line_addr);
    end else if (knob_axi_berr_pct > 0 && $urandom_range(99) < knob_axi_berr_pct) begin
      b.resp = AXI_RESP_SLVERR;
    end

    mem_store[aw.line_addr] = data;
    if (b.resp == AXI_RESP_OKAY || !berr_keep_meta.exists(aw.line_addr))
      meta_store[aw.line_addr] = aw.user;
    if (old_lines.exists(aw.line_addr)) old_lines[aw.line_addr].applied = 1;
    for (int i = 0; i < reads.size(); i++) begin
      if (reads[i].line_addr != aw.line_addr || !reads[i].take_new) continue;
      reads[i].data = data;
      reads[i].meta = meta_of(aw.line_addr);
      reads[i].poison = poison_of(aw.line_addr);
      reads[i].take_new = 0;
    end

    // WUSER poison goes to the reference model for the writes the monitor passes it
    if (aw.beats == 1) tb_check(wuser_beats == '0, $sformatf(
                                "axi: metadata-only write of line %h with WUSER set", aw.line_addr));
    else if (tb_variant_md == 0 || strobes != '0)
      tb_top.u_mon.model.on_axi_wuser(aw.line_addr, wuser_beats);
    b.id = aw.id;
    b.line_addr = aw.line_addr;
    b.ready = tb_cycle + ((knob_axi_b_lat > 0) ? longint'(knob_axi_b_lat) : latency() / 2 + 1);
    b.held = b_hold_meta && aw.beats == 1;
    bs.push_back(b);
  endfunction

  // Oldest entry per ID is eligible, any ID may go first
  function automatic int pick_read();
    int cands[$];
    bit seen [int];
    for (int i = 0; i < reads.size(); i++) begin
      if (seen.exists(int'(reads[i].id))) continue;
      seen[int'(reads[i].id)] = 1;
      if (reads[i].ready <= tb_cycle + 1) cands.push_back(i);
    end
    if (cands.size() == 0) return -1;
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  function automatic int pick_b();
    int cands[$];
    bit seen [int];
    for (int i = 0; i < bs.size(); i++) begin
      if (bs[i].held) continue;
      if (seen.exists(int'(bs[i].id))) continue;
      seen[int'(bs[i].id)] = 1;
      if (bs[i].ready <= tb_cycle + 1) cands.push_back(i);
    end
    if (cands.size() == 0) return -1;
    return cands[$urandom_range(cands.size()-1)];
  endfunction

  // Held B responses
  function automatic int held_b_count();
    int n;
    n = 0;
    foreach (bs[i]) if (bs[i].held) n++;
    return n;
  endfunction

  function automatic bit b_held_for(line_addr_t line_addr);
    foreach (bs[i]) if (bs[i].held && bs[i].line_addr == line_addr) return 1;
    return 0;
  endfunction

  function automatic void release_b(line_addr_t line_addr);
    foreach (bs[i]) if (bs[i].line_addr == line_addr) bs[i].held = 0;
  endfunction

  function automatic void release_all_b();
    b_hold_meta = 0;
    foreach (bs[i]) bs[i].held = 0;
  endfunction

  final if (reads_over_write != 0)
    $display("axi: %0d reads met an outstanding write of their line", reads_over_write);

  always @(posedge clk) begin
    if (!rst_n || dut_was_in_reset()) begin
      out_cycles = 0;
      rready_low = 0;
      if (home_axi_arvalid || home_axi_awvalid || home_axi_wvalid)
        tb_error("axi: valid asserted during reset");
      if (home_axi_rready || home_axi_bready)
        tb_error("axi: ready asserted during reset");
    end else begin
      // BREADY and RREADY rise in the second cycle out of reset; RREADY may drop later
      // while the slice's R buffer is full, which never lasts long
      out_cycles++;
      if (out_cycles >= 3 || (out_cycles == 2 && knob_chk_reset_edge != 0))
        tb_check(home_axi_bready && (home_axi_rready || out_cycles > 2), $sformatf(
                 "axi: RREADY %0d BREADY %0d in cycle %0d out of reset",
                 home_axi_rready,
                 home_axi_bready,
                 out_cycles
                 ));
      rready_low = home_axi_rready ? 0 : rready_low + 1;
      if (out_cycles > 2 && rready_low == RREADY_LOW_MAX)
        tb_error($sformatf("axi: RREADY low for %0d cycles", RREADY_LOW_MAX));
    end
    if (!rst_n) begin
      reset_model();
      axi_home_arready <= 1'b1;
      axi_home_awready <= 1'b1;
      axi_home_wready  <= 1'b1;
      axi_home_rvalid  <= 1'b0;
      axi_home_bvalid  <= 1'b0;
    end else begin
      // AR
      if (home_axi_arvalid && !first_ar_cycle.exists(home_axi_araddr[ADDR_W-1:LINE_OFS_W]))
        first_ar_cycle[home_axi_araddr[ADDR_W-1:LINE_OFS_W]] = tb_cycle;
      if (home_axi_arvalid && arready_q) begin
        rd_t rd;
        line_addr_t line_addr;
        line_addr = home_axi_araddr[ADDR_W-1:LINE_OFS_W];
        // a line is two beats; MD also reads metadata alone in one beat
        tb_check(
            (home_axi_arlen == 8'd1 || (tb_variant_md != 0 && home_axi_arlen == 8'd0)) &&
                 home_axi_arsize == 3'd5 && home_axi_arburst == 2'b01 &&
                 home_axi_araddr[LINE_OFS_W-1:0] == '0,
            $sformatf(
            "axi: read len %0d size %0d burst %0d addr %h",
            home_axi_arlen,
            home_axi_arsize,
            home_axi_arburst,
            home_axi_araddr
            ));
        tb_check(home_axi_arcache == 4'b0011 && home_axi_arprot == 3'b000, $sformatf(
                 "axi: ARCACHE %b ARPROT %b", home_axi_arcache, home_axi_arprot));
        tb_check(!read_ids.exists(int'(home_axi_arid)), $sformatf(
                 "axi: ARID %0d reused while its read is in flight", home_axi_arid));
        read_ids[int'(home_axi_arid)] = 1;
        rd.id = home_axi_arid;
        rd.line_addr = line_addr;
        rd.beats = int'(home_axi_arlen) + 1;
        rd.ready = tb_cycle + latency();
        if (read_latency_next.exists(line_addr)) begin
          rd.ready = tb_cycle + longint'(read_latency_next[line_addr]);
          read_latency_next.delete(line_addr);
        end
        rd.data = mem_read(line_addr);
        rd.meta = meta_of(line_addr);
        rd.poison = poison_of(line_addr);
        rd.take_new = 0;
        rd.gap = 0;
        if (r_gap_next.exists(line_addr)) begin
          rd.gap = r_gap_next[line_addr];
          r_gap_next.delete(line_addr);
        end
        // Reads and writes are not ordered on AXI, so a read that meets an outstanding write of
        // its line gets the old or the new contents at random. A read that picks the new ones
        // before the write's data is in gets them once the write is applied, and the old ones if
        // it is answered first.
        if (write_pending.exists(line_addr)) begin
          reads_over_write++;
          if ($urandom_range(1) == 0 || !old_lines[line_addr].applied) begin
            rd.data = old_lines[line_addr].data;
            rd.meta = old_lines[line_addr].meta;
            rd.poison = old_lines[line_addr].poison;
          end
          rd.take_new = !old_lines[line_addr].applied && $urandom_range(1) == 1;
        end
        rd.resp = AXI_RESP_OKAY;
        rd.err_beats = '0;
        if (rerr_lines.exists(line_addr)) begin
          rd.resp = AXI_RESP_SLVERR;
          rerr_lines.delete(line_addr);
        end else if (rerr_beats.exists(line_addr)) begin
          rd.err_beats = rerr_beats[line_addr];
          rerr_beats.delete(line_addr);
        end else if (knob_axi_rerr_pct > 0 && $urandom_range(99) < knob_axi_rerr_pct) begin
          rd.resp = AXI_RESP_SLVERR;
        end
        reads.push_back(rd);
        ar_count++;
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
        tb_check(reads_open <= READ_SLOTS, $sformatf("axi: %0d reads in flight", reads_open));
      end

      // AW and W
      if (home_axi_awvalid && awready_q) begin
        aw_t aw;
        line_addr_t line_addr;
        line_addr = home_axi_awaddr[ADDR_W-1:LINE_OFS_W];
        tb_check(
            (home_axi_awlen == 8'd1 || (tb_variant_md != 0 && home_axi_awlen == 8'd0)) &&
                 home_axi_awsize == 3'd5 && home_axi_awburst == 2'b01 &&
                 home_axi_awaddr[LINE_OFS_W-1:0] == '0,
            $sformatf(
            "axi: write len %0d size %0d burst %0d addr %h",
            home_axi_awlen,
            home_axi_awsize,
            home_axi_awburst,
            home_axi_awaddr
            ));
        tb_check(!write_pending.exists(line_addr), $sformatf(
                 "axi: second write to line %h before the first one's B", line_addr));
        tb_check(home_axi_awcache == 4'b0011 && home_axi_awprot == 3'b000, $sformatf(
                 "axi: AWCACHE %b AWPROT %b", home_axi_awcache, home_axi_awprot));
        tb_check(!write_ids.exists(int'(home_axi_awid)), $sformatf(
                 "axi: AWID %0d reused while its write is in flight", home_axi_awid));
        if (tb_variant_md == 0)
          tb_check(home_axi_awuser == '0, $sformatf("axi: AWUSER %h in SF", home_axi_awuser));
        write_ids[int'(home_axi_awid)] = 1;
        write_pending[line_addr] = 1;
        old_lines[line_addr] = '{
            data: mem_read(line_addr),
            meta: meta_of(line_addr),
            poison: poison_of(line_addr),
            applied: 0
        };
        aw.id = home_axi_awid;
        aw.line_addr = line_addr;
        aw.beats = int'(home_axi_awlen) + 1;
        aw.user = home_axi_awuser;
        aws.push_back(aw);
        aw_count++;
      end
      if (home_axi_wvalid && wready_q) begin
        w_t w;
        w.data   = home_axi_wdata;
        w.strb   = home_axi_wstrb;
        w.last   = home_axi_wlast;
        w.poison = home_axi_wuser[0];
        ws.push_back(w);
      end
      apply_write();

      // R
      if (r_busy && r_gap > 0) begin
        r_gap--;
      end else if (r_busy && home_axi_rready) begin
        r_beats++;
        r_beat++;
        if (r_beat == r_cur.beats) begin
          r_busy = 0;
          reads_open--;
          read_ids.delete(int'(r_cur.id));
        end else begin
          r_gap = r_cur.gap;
        end
      end
      if (!r_busy) begin
        int idx;
        idx = ($urandom_range(99) < knob_axi_rvalid_pct) ? pick_read() : -1;
        if (idx >= 0) begin
          r_cur = reads[idx];
          reads.delete(idx);
          r_beat = 0;
          r_busy = 1;
        end
      end
      axi_home_rvalid <= r_busy && r_gap == 0;
      if (r_busy) begin
        axi_home_rid   <= r_cur.id;
        axi_home_rdata <= r_cur.data[(r_beat%2)*DATA_W+:DATA_W];
        axi_home_rresp <= r_cur.err_beats[r_beat%2] ? AXI_RESP_SLVERR : r_cur.resp;
        axi_home_rlast <= (r_beat == r_cur.beats - 1);
        axi_home_ruser <= {r_cur.poison[r_beat%2], r_cur.meta};
      end

      // B
      if (b_busy && home_axi_bready) begin
        b_busy = 0;
        write_pending.delete(b_cur.line_addr);
        old_lines.delete(b_cur.line_addr);
        write_ids.delete(int'(b_cur.id));
      end
      if (!b_busy) begin
        int idx;
        idx = ($urandom_range(99) < knob_axi_bvalid_pct) ? pick_b() : -1;
        if (idx >= 0) begin
          b_cur = bs[idx];
          bs.delete(idx);
          b_busy = 1;
        end
      end
      axi_home_bvalid <= b_busy;
      if (b_busy) begin
        axi_home_bid   <= b_cur.id;
        axi_home_bresp <= b_cur.resp;
      end

      // Ready backpressure
      arready_q = ($urandom_range(99) < knob_axi_arready_pct);
      awready_q = ($urandom_range(99) < knob_axi_awready_pct);
      wready_q  = ($urandom_range(99) < knob_axi_wready_pct);
      axi_home_arready <= arready_q;
      axi_home_awready <= awready_q;
      axi_home_wready  <= wready_q;
    end
  end

endmodule
