// Replay of instruction streams logged by the ISA simulator

// One logged instruction and what the ISA simulator saw after it
class avc_replay_line;
  string source;
  int number;
  string mnemonic;
  avc_instr instr;
  avc_instr copies[$];
  int fault;
  bit fof;
  logic [CAUSE_W-1:0] cause;
  logic [TVAL_W-1:0] tval;
  string kind;
  int out_vstart;
  int out_vl;
  logic [FFLAGS_W-1:0] out_fflags;
  bit out_vxsat;

  function string name();
    return $sformatf("stimulus line %0d (%s %s)", number, source, mnemonic);
  endfunction
endclass

class avc_replay_test extends avc_test;
  `avc_register_test(avc_replay_test, "replay")

  avc_replay_line lines[$];
  string path;
  string load_error;
  int queue_depth;

  virtual function void configure(avc_env env);
    env.knobs.random_traffic = 1'b0;
    env.knobs.progress_every = 0;
    env.scalar.resume = 1'b0;
    env.scalar.refetch = 1'b1;
    queue_depth = urange(1, 6);
    if (!$value$plusargs("STIM=%s", path)) load_error = "no stimulus file given with +STIM";
    else load(path);
    $display("replay: %0d instructions from %s, %0d queued ahead of dispatch", lines.size(), path,
             queue_depth);
  endfunction

  // Read the stimulus, one instruction a line
  function void load(string file);
    int fd;
    int number;
    string text;
    fd = $fopen(file, "r");
    if (fd == 0) begin
      load_error = {"cannot open ", file};
      return;
    end
    while ($fgets(text, fd) > 0) begin
      number++;
      if (text.len() == 0 || text[0] == "#" || text == "\n") continue;
      if (!parse(text, number)) begin
        load_error = $sformatf("%s line %0d cannot be read: %s", file, number, text);
        break;
      end
    end
    $fclose(fd);
    if (load_error == "" && lines.size() == 0) load_error = {"no instruction in ", file};
  endfunction

  function bit parse(string text, int number);
    avc_replay_line line = new();
    avc_instr instr = new();
    string cls, mode, group, kind, mnemonic, source;
    int seq, eew, src_eew, idx_eew, nf, vl, evl, vstart, no_stop, flag_fp, flag_sat;
    int fault, fof, cause, out_vstart, out_vl, out_fflags, out_vxsat, plan;
    logic [TVAL_W-1:0] tval;
    int fields;
    fields = $sscanf(text, "%s %d %s %s %d %d %d %d %d %d %d %s %d %d %d %d %d %d %h %s %d %d %d %d %d %s",
                     source, seq, cls, mode, eew, src_eew, idx_eew, nf, vl, evl, vstart, group, no_stop,
                     flag_fp, flag_sat, fault, fof, cause, tval, kind, out_vstart, out_vl, out_fflags,
                     out_vxsat, plan, mnemonic);
    if (fields != 26) return 1'b0;

    // Dispatch fields
    case (cls)
      "LOAD": instr.op_class = FU_LOAD;
      "STORE": instr.op_class = FU_STORE;
      "MAC": instr.op_class = FU_MAC;
      "ALU": instr.op_class = FU_ALU;
      "PERM": instr.op_class = FU_PERM;
      default: return 1'b0;
    endcase
    case (mode)
      "UNIT": instr.mem_mode = MEM_UNIT;
      "STRIDED": instr.mem_mode = MEM_STRIDED;
      "INDEXED": instr.mem_mode = MEM_INDEXED;
      "FOF": instr.mem_mode = MEM_FOF;
      "WHOLE": instr.mem_mode = MEM_WHOLE;
      "MASK": instr.mem_mode = MEM_MASK;
      default: return 1'b0;
    endcase
    case (group)
      "RANGE": instr.group_mode = GRP_RANGE;
      "SINGLE": instr.group_mode = GRP_SINGLE;
      "SCALAR": instr.group_mode = GRP_SCALAR;
      default: return 1'b0;
    endcase
    if (!width(eew, instr.eew) || !width(src_eew, instr.src_eew) || !width(idx_eew, instr.idx_eew)) return 1'b0;
    if (nf < 1 || nf > 8 || vl < 0 || vl > MAX_ELEMS || evl < 0 || evl > MAX_ELEMS) return 1'b0;
    if (vstart < 0 || vstart >= MAX_ELEMS) return 1'b0;
    instr.nf_m1 = nf - 1;
    instr.vl = vl;
    instr.evl = evl;
    instr.evl_fixed = 1'b1;
    instr.vstart = vstart;
    instr.no_stop = no_stop != 0;
    instr.flag_fp = flag_fp != 0;
    instr.flag_sat = flag_sat != 0;
    instr.update();

    // Logged outcome
    line.source = source;
    line.number = number;
    line.mnemonic = mnemonic;
    line.instr = instr;
    line.fault = fault;
    line.fof = fof != 0;
    line.cause = CAUSE_W'(cause);
    line.tval = tval;
    line.kind = kind;
    line.out_vstart = out_vstart;
    line.out_vl = out_vl;
    line.out_fflags = FFLAGS_W'(out_fflags);
    line.out_vxsat = out_vxsat != 0;
    if (!(kind inside {"none", "trap", "trim"}) || (kind == "none") != (fault < 0)) return 1'b0;
    if (fault >= 0 && (!instr.is_memory() || fault < vstart || fault >= evl)) return 1'b0;
    if ((kind == "trim") && !(line.fof && fault > 0)) return 1'b0;
    lines.push_back(line);
    return 1'b1;
  endfunction

  function bit width(int bits, output eew_e eew);
    case (bits)
      8: eew = EEW_8;
      16: eew = EEW_16;
      32: eew = EEW_32;
      64: eew = EEW_64;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // Fault at the logged element, and spread the logged flags over the groups
  function void direct(avc_replay_line line, avc_instr instr);
    int groups[$];
    logic [5:0] flags = {line.out_fflags, line.out_vxsat};
    instr.vl = line.instr.vl;
    instr.evl = line.instr.evl;
    instr.evl_fixed = 1'b1;
    instr.update();
    if (line.fault >= 0) begin
      instr.fault_elem = line.fault;
      instr.fault_cause = line.cause;
      instr.fault_tval = line.tval;
      instr.fault_above = urange(0, 1);
    end
    if (!instr.flag_fp && !instr.flag_sat) return;
    for (int k = 0; k < MAX_GROUPS; k++) if (instr.group_mask[k]) groups.push_back(k);
    groups.shuffle();
    instr.cpl_order = groups;
    instr.cpl_flags.delete();
    foreach (groups[i]) instr.cpl_flags.push_back('0);
    if (groups.size() == 0) return;
    for (int bit_index = 0; bit_index < 6; bit_index++)
      if (flags[bit_index]) begin
        instr.cpl_flags[urange(0, groups.size() - 1)][bit_index] = 1'b1;
        if (chance(30)) instr.cpl_flags[urange(0, groups.size() - 1)][bit_index] = 1'b1;
      end
  endfunction

  virtual task run(avc_env env);
    if (load_error != "") begin
      env.sb.fail({"replay: ", load_error});
      return;
    end
    foreach (lines[i]) begin
      direct(lines[i], lines[i].instr);
      lines[i].copies.push_back(lines[i].instr);
      while (env.scalar.stream.size() >= queue_depth) env.wait_cycles(1);
      env.scalar.push(lines[i].instr);
    end
    env.wait_idle();
  endtask

  // A refetched copy after a kill keeps the logged vl and directives
  virtual function void observe(avc_env env, avc_in_t in, avc_out_t out);
    avc_instr pending[$];
    if (out.kill_valid !== 1'b1) return;
    pending = env.scalar.stream;
    if (env.scalar.current != null) pending.push_front(env.scalar.current);
    foreach (pending[i]) begin
      avc_replay_line line = origin(pending[i]);
      if (line == null || known(line, pending[i])) continue;
      direct(line, pending[i]);
      line.copies.push_back(pending[i]);
    end
  endfunction

  function bit known(avc_replay_line line, avc_instr instr);
    foreach (line.copies[i]) if (line.copies[i] == instr) return 1'b1;
    return 1'b0;
  endfunction

  function avc_replay_line origin(avc_instr instr);
    avc_instr root = instr;
    while (root.refetched_from != null) root = root.refetched_from;
    foreach (lines[i]) if (lines[i].instr == root) return lines[i];
    return null;
  endfunction

  // Match the last copy's retire record and event against the log
  virtual function void final_check(avc_env env);
    int matched;
    int events;
    int refetched;
    foreach (lines[i]) begin
      avc_replay_line line = lines[i];
      avc_instr last = line.instr;
      string problem;
      while (last.refetch != null) last = last.refetch;
      if (last != line.instr) refetched++;
      problem = compare(line, last);
      if (line.kind != "none") events++;
      if (problem == "") matched++;
      else env.sb.fail($sformatf("replay: %s: %s", line.name(), problem));
    end
    $display("replay: %0d of %0d instructions match, %0d traps and trims, %0d refetched after a kill",
             matched, lines.size(), events, refetched);
  endfunction

  function string compare(avc_replay_line line, avc_instr instr);
    retire_outcome_e outcome;
    retire_t ret = instr.ret;
    answer_t answer = instr.answer;
    if (!instr.retired) return "never retired";
    outcome = line.kind == "trap" ? RET_TRAPPED : (line.kind == "trim" ? RET_TRIMMED : RET_COMPLETE);
    if (ret.outcome != outcome || int'(ret.vstart) != line.out_vstart || int'(ret.vl) != line.out_vl ||
        ret.fflags != line.out_fflags || ret.vxsat != line.out_vxsat)
      return $sformatf("QEMU %s vstart %0d vl %0d fflags %h vxsat %0d, retire record %s vstart %0d vl %0d fflags %h vxsat %0d",
                       line.kind, line.out_vstart, line.out_vl, line.out_fflags, line.out_vxsat,
                       ret.outcome.name(), ret.vstart, ret.vl, ret.fflags, ret.vxsat);
    if (line.kind == "none") return instr.event_cycle >= 0 ? "unexpected trap or trim event" : "";
    if (instr.event_cycle < 0) return {"no event for the logged ", line.kind};
    if (line.kind == "trap" && (answer.kind != ANS_TRAP || int'(answer.vstart) != line.out_vstart ||
                                int'(answer.vl) != line.out_vl || answer.cause != line.cause ||
                                answer.tval != line.tval))
      return $sformatf("QEMU trap vstart %0d vl %0d cause %0d tval %h, event %s vstart %0d vl %0d cause %0d tval %h",
                       line.out_vstart, line.out_vl, line.cause, line.tval, answer.kind.name(),
                       answer.vstart, answer.vl, answer.cause, answer.tval);
    if (line.kind == "trim" && (answer.kind != ANS_TRIM || int'(answer.vl) != line.out_vl ||
                                answer.vstart != '0 || answer.cause != '0 || answer.tval != '0))
      return $sformatf("QEMU trim to vl %0d, event %s vstart %0d vl %0d cause %0d", line.out_vl,
                       answer.kind.name(), answer.vstart, answer.vl, answer.cause);
    return "";
  endfunction
endclass
