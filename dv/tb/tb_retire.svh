// retire and context driver

ret_item_t ret_q[$];
int pack_loads = 2;
longint groups_driven = 0;
longint insns_driven = 0;
longint user_loads_driven = 0;
longint lane_histogram[5];
longint last_group_cycle = 0;
longint xlat_change_cycle = -1000;

// retire probe for latency measurements
longint probe_va = -1;
longint probe_drive_cycle = -1;

function automatic void push_insn(longint unsigned pc, bit [31:0] insn, bit [1:0] priv = 2'b00,
                                  longint unsigned va = 0, longint unsigned value = 0);
  ret_item_t item;
  item.kind = ItemInsn;
  item.pc = pc;
  item.insn = insn;
  item.priv = priv;
  item.va = va;
  item.value = value;
  item.count = 0;
  ret_q.push_back(item);
endfunction

function automatic void push_marker(item_kind_e kind, int count = 0, longint unsigned value = 0);
  ret_item_t item;
  item.pc = 0;
  item.insn = 0;
  item.priv = 0;
  item.va = 0;
  item.kind = kind;
  item.count = count;
  item.value = value;
  ret_q.push_back(item);
endfunction

function automatic void push_break();
  push_marker(ItemBreak);
endfunction

function automatic void push_idle(int cycles);
  if (cycles > 0) push_marker(ItemIdle, cycles);
endfunction

function automatic void push_switch(int asid);
  push_marker(ItemSwitch, 0, longint'(asid));
endfunction

function automatic void push_flush();
  push_marker(ItemFlush);
endfunction

function automatic void push_xlat(bit enable);
  push_marker(ItemXlat, 0, longint'(enable));
endfunction

function automatic void ret_pop();
  void'(ret_q.pop_front());
  timing_retire_head();
endfunction

// Packs up to four instructions and two loads per cycle, in order. Markers end the group,
// and a switch or flush is asserted in the cycle of the group that follows it.
function automatic void drive_retire(bit in_reset);
  int lanes = 0;
  int loads = 0;
  bit ctx_switch = 1'b0;
  bit ctx_flush = 1'b0;
  bit idle = 1'b0;
  ret_item_t group[4];

  timing_step();
  while (ret_q.size() > 0 && lanes < 4 && !idle) begin
    ret_item_t item = ret_q[0];
    case (item.kind)
      ItemIdle: begin
        if (lanes == 0) begin
          ret_q[0].count--;
          if (ret_q[0].count <= 0) ret_pop();
        end
        idle = 1'b1;
      end
      ItemBreak: begin
        ret_pop();
        if (lanes > 0) idle = 1'b1;
      end
      ItemSwitch, ItemFlush, ItemXlat: begin
        if (lanes > 0) begin
          idle = 1'b1;
        end else begin
          ret_pop();
          if (item.kind == ItemSwitch) begin
            ctx_switch = 1'b1;
            prev_asid  = cur_asid;
            cur_asid   = int'(item.value);
          end else if (item.kind == ItemFlush) begin
            ctx_flush = 1'b1;
          end else begin
            cur_xlat_en = item.value[0];
            xlat_change_cycle = cycle;
          end
        end
      end
      default: begin
        if (is_load_insn(item.insn) && loads == pack_loads || !timing_head_ready()) begin
          idle = 1'b1;
        end else begin
          ret_pop();
          group[lanes] = item;
          lanes++;
          if (is_load_insn(item.insn)) loads++;
        end
      end
    endcase
  end

  s_ctx_asid = 16'(cur_asid);
  s_ctx_xlat_en = cur_xlat_en;
  s_ctx_switch = ctx_switch;
  s_ctx_flush = ctx_flush;
  s_ret_valid = '0;
  for (int i = 0; i < 4; i++) begin
    s_ret_pc[i*64+:64] = i < lanes ? group[i].pc : 64'h0;
    s_ret_insn[i*32+:32] = i < lanes ? group[i].insn : 32'h0;
    s_ret_priv[i*2+:2] = i < lanes ? group[i].priv : 2'b00;
    s_ret_va[i*64+:64] = i < lanes ? group[i].va : 64'h0;
    s_ret_value[i*64+:64] = i < lanes ? group[i].value : 64'h0;
    s_ret_valid[i] = i < lanes;
  end

  if (in_reset) return;
  if (ctx_switch) switch_cycle = cycle;
  if (ctx_flush) flush_cycle = cycle;
  if (ctx_switch || ctx_flush) sb_context_event();
  if (lanes > 0 || ctx_switch || ctx_flush) note_progress();
  if (lanes == 0 && !ctx_switch) return;

  groups_driven++;
  lane_histogram[lanes]++;
  last_group_cycle = cycle;
  mpf_model_context(cur_asid, int'(cur_xlat_en));
  mpf_model_group(cycle, int'(ctx_switch));
  for (int i = 0; i < lanes; i++) begin
    mpf_model_lane(group[i].pc, group[i].insn, int'(group[i].priv), group[i].va, group[i].value);
    insns_driven++;
    if (is_load_insn(group[i].insn) && group[i].priv == 2'b00) begin
      user_loads_driven++;
      feedback_demand(group[i].va);
      if (probe_va >= 0 && group[i].va == probe_va) probe_drive_cycle = cycle;
    end
  end
  mpf_model_group_end();
  need_collect();
endfunction

function automatic bit retire_idle();
  return ret_q.size() == 0;
endfunction

// trace replay, five hex fields a line: pc insn priv va value
function automatic int load_trace(string path, int limit = 0);
  int fd;
  int count = 0;
  string line;
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open trace %s", path));
    return -1;
  end
  while (!$feof(
      fd
  ) && (limit == 0 || count < limit)) begin
    longint unsigned pc, va, value;
    int unsigned insn, priv;
    int fields;
    if ($fgets(line, fd) == 0) break;
    if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
    fields = $sscanf(line, "%h %h %h %h %h", pc, insn, priv, va, value);
    if (fields != 5) begin
      fail($sformatf("bad trace line in %s: %s", path, line));
      break;
    end
    push_insn(pc, insn, priv[1:0], va, value);
    count++;
  end
  $fclose(fd);
  return count;
endfunction
