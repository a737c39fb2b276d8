// Reader and player of directed case files
module wf_tb_cases
  import wf_pkg::*;
  import wf_tb_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  typedef enum int {
    CC_REQ,
    CC_EVICT,
    CC_STORE,
    CC_DELAY,
    CC_DELAY_TO,
    CC_INJECT,
    CC_WAIT_IDLE
  } case_kind_e;

  typedef struct {
    case_kind_e  kind;
    longint      cycle;
    int          agent;
    req_opcode_e opcode;
    addr_t       addr;
    atomic_op_e  atomic_op;
    tb_chan_e    ch;
    int          cycles;
    logic [63:0] value;
    int          line_no;
  } case_cmd_t;

  case_cmd_t cmds[$];

  function automatic bit parse_opcode(string name, output req_opcode_e opcode);
    req_opcode_e op;
    op = op.first();
    forever begin
      if (op.name() == name || op.name() == {"REQ_", name}) begin
        opcode = op;
        return 1;
      end
      if (op == op.last()) break;
      op = op.next();
    end
    return 0;
  endfunction

  function automatic bit parse_atomic(string name, output atomic_op_e aop);
    atomic_op_e op;
    op = op.first();
    forever begin
      if (op.name() == name || op.name() == {"ATM_", name}) begin
        aop = op;
        return 1;
      end
      if (op == op.last()) break;
      op = op.next();
    end
    return 0;
  endfunction

  function automatic bit parse_channel(string name, output tb_chan_e ch);
    case (name)
      "REQ":   ch = CH_REQ;
      "RSP":   ch = CH_RSP;
      "DAT":   ch = CH_DAT;
      "SNP":   ch = CH_SNP;
      default: return 0;
    endcase
    return 1;
  endfunction

  // Words of a line, split at blanks
  function automatic void split_words(string text, ref string words[$]);
    string word;
    words.delete();
    word = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] inside {" ", "\t", "\n", 8'd13}) begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(text[i])};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  function automatic bit parse_int(string word, output longint value);
    value = 0;
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++) if (!(word[i] inside {["0" : "9"]})) return 0;
    value = word.atoi();
    return 1;
  endfunction

  function automatic bit parse_hex(string word, output logic [63:0] value);
    value = '0;
    if (word.len() > 2 && word[0] == "0" && (word[1] == "x" || word[1] == "X"))
      word = word.substr(2, word.len() - 1);
    if (word.len() == 0) return 0;
    for (int i = 0; i < word.len(); i++)
    if (!(word[i] inside {["0" : "9"], ["a" : "f"], ["A" : "F"], "_"})) return 0;
    value = word.atohex();
    return 1;
  endfunction

  // Read every command of a file, or say why it cannot be read
  function automatic string load(string path);
    int fd;
    int line_no;
    string text;
    string words[$];
    longint cyc;
    longint number;
    logic [63:0] addr;
    int hash;
    case_cmd_t c;
    case_cmd_t blank;
    cmds.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return $sformatf("cannot open case file %s", path);
    line_no = 0;
    while ($fgets(
        text, fd
    ) > 0) begin
      line_no++;
      hash = -1;
      for (int i = 0; i < text.len(); i++) begin
        if (text[i] == "#") begin
          hash = i;
          break;
        end
      end
      if (hash == 0) continue;
      if (hash > 0) text = text.substr(0, hash - 1);
      split_words(text, words);
      if (words.size() == 0) continue;
      if (words.size() < 2 || !parse_int(words[0], cyc))
        return $sformatf("%s:%0d: expected a cycle and a command", path, line_no);
      c = blank;
      c.cycle = cyc;
      c.line_no = line_no;
      case (words[1])
        "req": begin
          if (words.size() < 5 || words.size() > 6 || !parse_int(
                  words[2], number
              ) || !parse_hex(
                  words[4], addr
              ))
            return $sformatf("%s:%0d: req needs agent, opcode and address", path, line_no);
          c.kind  = CC_REQ;
          c.agent = int'(number);
          c.addr  = addr_t'(addr);
          if (!parse_opcode(words[3], c.opcode))
            return $sformatf("%s:%0d: unknown opcode %s", path, line_no, words[3]);
          c.atomic_op = ATM_ADD;
          if (words.size() == 6 && !parse_atomic(words[5], c.atomic_op))
            return $sformatf("%s:%0d: unknown atomic op %s", path, line_no, words[5]);
        end
        "evict": begin
          if (words.size() != 4 || !parse_int(words[2], number) || !parse_hex(words[3], addr))
            return $sformatf("%s:%0d: evict needs agent and address", path, line_no);
          c.kind  = CC_EVICT;
          c.agent = int'(number);
          c.addr  = addr_t'(addr);
        end
        "store": begin
          if (words.size() < 4 || words.size() > 5 || !parse_int(words[2], number) ||
              !parse_hex(words[3], addr))
            return $sformatf("%s:%0d: store needs agent, address and an optional value", path,
                             line_no);
          c.kind  = CC_STORE;
          c.agent = int'(number);
          c.addr  = addr_t'(addr);
          c.value = '0;
          if (words.size() == 5 && !parse_hex(words[4], c.value))
            return $sformatf("%s:%0d: store value %s is not hex", path, line_no, words[4]);
        end
        "inject": begin
          if (words.size() != 3 || !(words[2] inside {"CE", "UE"}))
            return $sformatf("%s:%0d: inject needs CE or UE", path, line_no);
          c.kind  = CC_INJECT;
          c.value = (words[2] == "UE") ? 64'h2 : 64'h1;
        end
        "delay_to": begin
          if (words.size() != 5 || !parse_int(words[3], number) || !parse_channel(words[2], c.ch) ||
              c.ch == CH_REQ)
            return $sformatf("%s:%0d: delay_to needs channel, agent and cycles", path, line_no);
          c.kind  = CC_DELAY_TO;
          c.agent = int'(number);
          if (!parse_int(words[4], number))
            return $sformatf("%s:%0d: delay_to needs a cycle count", path, line_no);
          c.cycles = int'(number);
        end
        "delay": begin
          if (words.size() != 5 || !parse_int(words[3], number) || !parse_channel(words[2], c.ch))
            return $sformatf("%s:%0d: delay needs channel, agent and cycles", path, line_no);
          c.kind  = CC_DELAY;
          c.agent = int'(number);
          if (!parse_int(words[4], number))
            return $sformatf("%s:%0d: delay needs a cycle count", path, line_no);
          c.cycles = int'(number);
        end
        "wait_idle": c.kind = CC_WAIT_IDLE;
        default: return $sformatf("%s:%0d: unknown command %s", path, line_no, words[1]);
      endcase
      if (!(c.kind inside {CC_WAIT_IDLE, CC_INJECT}) && (c.agent < 0 || c.agent >= NUM_AGENTS))
        return $sformatf("%s:%0d: agent %0d out of range", path, line_no, c.agent);
      cmds.push_back(c);
    end
    $fclose(fd);
    if (cmds.size() == 0) return $sformatf("case file %s has no commands", path);
    return "";
  endfunction

  // Features the slice does not build yet make the case blocked
  function automatic string blocked_reason();
    foreach (cmds[i]) begin
      if (cmds[i].kind == CC_EVICT && knob_en_victim == 0)
        return $sformatf("blocked: line %0d evicts, Victim not built", cmds[i].line_no);
      if (cmds[i].kind == CC_STORE && cmds[i].agent >= NUM_CACHE_AGENTS)
        return $sformatf("line %0d: I/O agent %0d stores", cmds[i].line_no, cmds[i].agent);
      if (cmds[i].kind == CC_REQ) begin
        case (cmds[i].opcode)
          REQ_READ_SHARED, REQ_READ_UNIQUE: ;
          REQ_UPGRADE: if (knob_en_upgrade == 0) return "blocked: case uses UPGRADE, not built";
          REQ_VICTIM_CLEAN, REQ_VICTIM_DIRTY:
          if (knob_en_victim == 0) return "blocked: case uses VICTIM, not built";
          REQ_ATOMIC: if (knob_en_atomic == 0) return "blocked: case uses ATOMIC, not built";
          default: if (knob_en_io == 0) return "blocked: case uses I/O requests, not built";
        endcase
        if (cmds[i].agent >= NUM_CACHE_AGENTS &&
            !(cmds[i].opcode inside {REQ_IO_READ, REQ_IO_WRITE, REQ_IO_WRITE_PARTIAL}))
          return $sformatf(
              "line %0d: I/O agent %0d issues %s",
              cmds[i].line_no,
              cmds[i].agent,
              cmds[i].opcode.name()
          );
      end
    end
    return "";
  endfunction

  // Addresses of another slice are moved into ours, keeping distinct lines distinct
  function automatic line_addr_t map_line(addr_t addr, bit remap);
    line_addr_t line_addr;
    line_addr = addr[ADDR_W-1:LINE_OFS_W];
    if (!remap) return line_addr;
    return {line_addr[LINE_ADDR_W-SLICE_W-1:0], slice_id_t'(knob_slice)};
  endfunction

  task automatic run_case(string path, output string reason);
    longint start;
    bit remap;
    reason = load(path);
    if (reason != "") return;
    reason = blocked_reason();
    if (reason != "") return;
    remap = 0;
    foreach (cmds[i])
      if (cmds[i].kind inside {CC_REQ, CC_EVICT, CC_STORE} && slice_of(
              cmds[i].addr[ADDR_W-1:LINE_OFS_W]
          ) != slice_id_t'(knob_slice))
        remap = 1;
    start = tb_cycle;
    foreach (cmds[i]) begin
      while (tb_cycle < start + cmds[i].cycle) @(posedge clk);
      case (cmds[i].kind)
        CC_REQ: begin
          if (cmds[i].agent < NUM_CACHE_AGENTS)
            push_req(cmds[i].agent, cmds[i].opcode, map_line(cmds[i].addr, remap), tb_cycle,
                     cmds[i].atomic_op);
          else push_req(cmds[i].agent, cmds[i].opcode, map_line(cmds[i].addr, remap), tb_cycle);
        end
        CC_EVICT: push_cmd(cmds[i].agent, CMD_EVICT, map_line(cmds[i].addr, remap), tb_cycle);
        // a store waits in the agent's queue until the line is held E or M
        CC_STORE:
        push_cmd(cmds[i].agent, CMD_STORE, map_line(cmds[i].addr, remap), tb_cycle, cmds[i].value);
        CC_DELAY: fab_hold_next[cmds[i].agent][cmds[i].ch] += cmds[i].cycles;
        CC_DELAY_TO: fab_hold_to[cmds[i].agent][cmds[i].ch] += cmds[i].cycles;
        CC_INJECT: begin
          bit err;
          tb_top.u_apb.apb_write(12'h00c, 32'(cmds[i].value), err);
          if (err) tb_error("case: PSLVERR on the write of INJECT");
        end
        CC_WAIT_IDLE: begin
          @(posedge clk);
          while (!tb_idle()) @(posedge clk);
        end
        default:  ;
      endcase
    end
  endtask

endmodule
