// AXI4 memory for the memory interface testbench: random ready, random latency, responses out
// of order across IDs and interleaved R beats. Reads see memory as of their AR, and writes land
// when their B is taken, so a read issued before an older write's B returns stale data.
module tb_mem_axi_slave
  import wf_pkg::*;
  import tb_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                    arvalid,
    output logic                    arready,
    input  logic [    AXI_ID_W-1:0] arid,
    input  logic [  AXI_ADDR_W-1:0] araddr,
    input  logic [             7:0] arlen,
    input  logic [             2:0] arsize,
    input  logic [             1:0] arburst,
    output logic                    rvalid,
    input  logic                    rready,
    output logic [    AXI_ID_W-1:0] rid,
    output logic [  AXI_DATA_W-1:0] rdata,
    output logic [             1:0] rresp,
    output logic                    rlast,
    output logic [ AXI_RUSER_W-1:0] ruser,
    input  logic                    awvalid,
    output logic                    awready,
    input  logic [    AXI_ID_W-1:0] awid,
    input  logic [  AXI_ADDR_W-1:0] awaddr,
    input  logic [             7:0] awlen,
    input  logic [             2:0] awsize,
    input  logic [             1:0] awburst,
    input  logic [AXI_AWUSER_W-1:0] awuser,
    input  logic                    wvalid,
    output logic                    wready,
    input  logic [  AXI_DATA_W-1:0] wdata,
    input  logic [  AXI_STRB_W-1:0] wstrb,
    input  logic                    wlast,
    input  logic [ AXI_WUSER_W-1:0] wuser,
    output logic                    bvalid,
    input  logic                    bready,
    output logic [    AXI_ID_W-1:0] bid,
    output logic [             1:0] bresp
);

  typedef logic [LINE_ADDR_W:0] beat_key_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    longint              ready_cycle;
    int                  next_beat;
    beat_data_t          data[2];
    logic                poison[2];
  } rd_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
  } aw_t;

  typedef struct {
    beat_data_t data;
    beat_be_t   strb;
    logic       poison;
    logic       last;
  } w_t;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    line_addr_t          line;
    longint              ready_cycle;
    w_t                  beats[2];
  } wr_t;

  // Knobs, set by the test
  int                        ar_ready_pct = 100;
  int                        aw_ready_pct = 100;
  int                        w_ready_pct = 100;
  int                        r_gap_pct = 0;
  int                        lat_min = 4;
  int                        lat_max = 12;
  int                        b_lat_min = 2;
  int                        b_lat_max = 10;
  bit                        interleave = 0;
  bit                        freeze_ar = 0;
  bit                        freeze_aw = 0;
  bit                        freeze_r = 0;
  bit                        freeze_b = 0;
  bit                        hold_second_beat = 0;

  // Counts for the test
  int                        errors = 0;
  int                        ar_count = 0;
  int                        aw_count = 0;
  int                        r_beats = 0;
  int                        reads_with_err = 0;
  int                        writes_with_err = 0;
  longint                    cycle = 0;
  line_addr_t                ar_lines             [         $];
  line_addr_t                aw_lines             [         $];

  beat_data_t                mem_data             [beat_key_t];
  beat_be_t                  mem_poison           [beat_key_t];

  rd_t                       reads                [         $];
  aw_t                       aws                  [         $];
  w_t                        ws                   [         $];
  wr_t                       writes               [         $];
  logic       [AXI_ID_W-1:0] r_cur_id;
  int                        w_beat_count = 0;

  function automatic beat_data_t peek_data(line_addr_t line, logic beat);
    beat_key_t key;
    key = {line, beat};
    return mem_data.exists(key) ? mem_data[key] : init_beat(line, beat);
  endfunction

  function automatic beat_be_t peek_poison(line_addr_t line, logic beat);
    beat_key_t key;
    key = {line, beat};
    return mem_poison.exists(key) ? mem_poison[key] : '0;
  endfunction

  function automatic void apply_write(wr_t wr);
    beat_key_t  key;
    beat_data_t data;
    beat_be_t   poison;
    for (int b = 0; b < 2; b++) begin
      key    = {wr.line, 1'(b)};
      data   = peek_data(wr.line, 1'(b));
      poison = peek_poison(wr.line, 1'(b));
      for (int i = 0; i < BE_W; i++) begin
        if (wr.beats[b].strb[i]) begin
          data[8*i+:8] = wr.beats[b].data[8*i+:8];
          poison[i]    = wr.beats[b].poison;
        end
      end
      mem_data[key]   = data;
      mem_poison[key] = poison;
    end
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("FAIL axi slave @%0d: %s", cycle, what);
  endfunction

  function automatic longint latency(int lo, int hi);
    return longint'(lo + $urandom_range(hi - lo));
  endfunction

  // Outstanding writes of a line, from AW to B
  function automatic bit line_writing(line_addr_t line);
    foreach (aws[i]) begin
      if (aws[i].line == line) return 1;
    end
    foreach (writes[i]) begin
      if (writes[i].line == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit id_writing(logic [AXI_ID_W-1:0] id);
    foreach (aws[i]) begin
      if (aws[i].id == id) return 1;
    end
    foreach (writes[i]) begin
      if (writes[i].id == id) return 1;
    end
    return 0;
  endfunction

  // Forget everything in flight, as the reset shared with the slice requires
  function automatic void flush();
    reads.delete();
    aws.delete();
    ws.delete();
    writes.delete();
    w_beat_count = 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush();
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
    end else begin
      cycle++;

      // AR
      if (arvalid && arready) begin
        rd_t rd;
        rd.id = arid;
        rd.line = araddr[AXI_ADDR_W-1:LINE_OFS_W];
        rd.ready_cycle = cycle + latency(lat_min, lat_max);
        rd.next_beat = 0;
        for (int b = 0; b < 2; b++) begin
          rd.data[b]   = peek_data(rd.line, 1'(b));
          rd.poison[b] = (peek_poison(rd.line, 1'(b)) != '0);
        end
        if (arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01 || araddr[5:0] != 0) begin
          fail($sformatf(
               "AR shape len=%0d size=%0d burst=%0d addr=%h", arlen, arsize, arburst, araddr));
        end
        foreach (reads[i]) begin
          if (reads[i].id == arid) fail($sformatf("ARID %0d reused while outstanding", arid));
        end
        reads.push_back(rd);
        ar_lines.push_back(rd.line);
        ar_count++;
      end
      arready <= !freeze_ar && ($urandom_range(99) < ar_ready_pct);

      // R
      if (!rvalid || rready) begin
        int pick;
        int cands[$];
        pick = 0;
        cands.delete();
        if (rvalid) begin
          foreach (reads[i]) begin
            if (reads[i].id == r_cur_id) begin
              pick = i;
            end
          end
          r_beats++;
          if (reads[pick].next_beat == 1) begin
            if (read_err_beat(reads[pick].line, 0) || read_err_beat(reads[pick].line, 1)) begin
              reads_with_err++;
            end
            reads.delete(pick);
          end else begin
            reads[pick].next_beat = 1;
          end
        end
        rvalid <= 1'b0;
        if (!freeze_r && ($urandom_range(99) >= r_gap_pct)) begin
          int in_progress;
          in_progress = -1;
          foreach (reads[i]) begin
            if (reads[i].next_beat == 1) in_progress = i;
          end
          if (hold_second_beat) begin
            foreach (reads[i]) begin
              if (reads[i].ready_cycle <= cycle && reads[i].next_beat == 0) cands.push_back(i);
            end
          end else if (!interleave && in_progress >= 0) begin
            cands.push_back(in_progress);
          end else begin
            foreach (reads[i]) begin
              if (reads[i].ready_cycle <= cycle) cands.push_back(i);
            end
          end
          if (cands.size() > 0) begin
            int   k;
            logic b;
            k = cands[$urandom_range(cands.size()-1)];
            b = 1'(reads[k].next_beat);
            r_cur_id <= reads[k].id;
            rvalid   <= 1'b1;
            rid      <= reads[k].id;
            rdata    <= reads[k].data[b];
            rresp    <= read_resp(reads[k].line, b);
            rlast    <= b;
            ruser    <= {reads[k].poison[b], META_W'($urandom)};
          end
        end
      end

      // AW
      if (awvalid && awready) begin
        aw_t aw;
        aw.id   = awid;
        aw.line = awaddr[AXI_ADDR_W-1:LINE_OFS_W];
        if (awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01 || awaddr[5:0] != 0 ||
            awuser != '0) begin
          fail($sformatf(
               "AW shape len=%0d size=%0d burst=%0d addr=%h user=%h",
               awlen,
               awsize,
               awburst,
               awaddr,
               awuser
               ));
        end
        if (line_writing(aw.line)) fail($sformatf("second write to line %h on AXI", aw.line));
        if (id_writing(aw.id)) fail($sformatf("AWID %0d reused while outstanding", aw.id));
        aws.push_back(aw);
        aw_lines.push_back(aw.line);
        aw_count++;
      end
      awready <= !freeze_aw && ($urandom_range(99) < aw_ready_pct);

      // W, which may run ahead of AW
      if (wvalid && wready) begin
        w_t w;
        w.data   = wdata;
        w.strb   = wstrb;
        w.poison = wuser[0];
        w.last   = wlast;
        if (wlast != (w_beat_count == 1)) fail("WLAST not on the second beat");
        w_beat_count = (w_beat_count + 1) % 2;
        ws.push_back(w);
      end
      wready <= ($urandom_range(99) < w_ready_pct);

      while (aws.size() > 0 && ws.size() >= 2) begin
        wr_t wr;
        wr.id = aws[0].id;
        wr.line = aws[0].line;
        wr.ready_cycle = cycle + latency(b_lat_min, b_lat_max);
        wr.beats[0] = ws.pop_front();
        wr.beats[1] = ws.pop_front();
        void'(aws.pop_front());
        writes.push_back(wr);
      end

      // B, out of order; the write lands when its B is taken
      if (!bvalid || bready) begin
        int pick;
        int cands[$];
        pick = 0;
        cands.delete();
        if (bvalid) begin
          foreach (writes[i]) begin
            if (writes[i].id == bid) begin
              pick = i;
            end
          end
          apply_write(writes[pick]);
          if (write_err_line(writes[pick].line)) begin
            writes_with_err++;
          end
          writes.delete(pick);
        end
        bvalid <= 1'b0;
        if (!freeze_b) begin
          foreach (writes[i]) begin
            if (writes[i].ready_cycle <= cycle) cands.push_back(i);
          end
          if (cands.size() > 0) begin
            int k;
            k = cands[$urandom_range(cands.size()-1)];
            bvalid <= 1'b1;
            bid    <= writes[k].id;
            bresp  <= write_err_line(writes[k].line) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
          end
        end
      end
    end
  end

  function automatic bit idle();
    return reads.size() == 0 && aws.size() == 0 && ws.size() == 0 && writes.size() == 0 &&
        !rvalid && !bvalid;
  endfunction

endmodule
