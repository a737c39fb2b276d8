// Memory interface testbench: initial memory contents and the address map of injected errors
package tb_mem_pkg;
  import wf_pkg::*;

  // Lines whose top nibble is READ_ERR_TAG return an error on one beat, chosen by bit 1,
  // and lines tagged WRITE_ERR_TAG answer every write with SLVERR
  localparam logic [3:0] READ_ERR_TAG = 4'hA;
  localparam logic [3:0] WRITE_ERR_TAG = 4'hB;

  function automatic logic [31:0] mix32(logic [63:0] key);
    logic [63:0] x;
    x = key ^ 64'h9e37_79b9_7f4a_7c15;
    x = (x ^ (x >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    x = (x ^ (x >> 27)) * 64'h94d0_49bb_1331_11eb;
    x = x ^ (x >> 31);
    return x[31:0];
  endfunction

  function automatic beat_data_t init_beat(line_addr_t line, logic beat);
    beat_data_t data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[32*w+:32] = mix32({line, beat, 3'(w), 18'h2a5c3});
    end
    return data;
  endfunction

  function automatic logic read_err_beat(line_addr_t line, logic beat);
    return (line[LINE_ADDR_W-1-:4] == READ_ERR_TAG) && (beat == line[1]);
  endfunction

  function automatic logic [1:0] read_resp(line_addr_t line, logic beat);
    if (!read_err_beat(line, beat)) begin
      return AXI_RESP_OKAY;
    end
    return line[2] ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
  endfunction

  function automatic logic write_err_line(line_addr_t line);
    return line[LINE_ADDR_W-1-:4] == WRITE_ERR_TAG;
  endfunction

  function automatic beat_data_t rand_beat();
    beat_data_t data;
    for (int w = 0; w < DATA_W / 32; w++) begin
      data[32*w+:32] = $urandom;
    end
    return data;
  endfunction

endpackage
