package tb_pkg;

  // environment: page tables and memory image
  import "DPI-C" function void mpf_env_clear(input int seed);
  import "DPI-C" function void mpf_env_map(
    input int asid,
    input longint vpn,
    input longint ppn,
    input int flags
  );
  import "DPI-C" function int mpf_env_walk(
    input int asid,
    input longint vpn,
    output longint ppn,
    output int flags
  );
  import "DPI-C" function int mpf_env_reverse(
    input int asid,
    input longint ppn,
    output longint vpn,
    output int flags
  );
  import "DPI-C" function longint mpf_env_read64(input longint pa);
  import "DPI-C" function void mpf_env_write64(
    input longint pa,
    input longint data
  );
  import "DPI-C" function int mpf_env_write_va(
    input int asid,
    input longint va,
    input longint data
  );

  // reference model
  import "DPI-C" function void mpf_model_reset();
  import "DPI-C" function void mpf_model_config(
    input int ctrl,
    input int d,
    input int strict_stride
  );
  import "DPI-C" function void mpf_model_limits(input int k_max);
  import "DPI-C" function int mpf_model_chase_take(
    output longint va,
    output int kind,
    output int pf_id
  );
  import "DPI-C" function void mpf_model_context(
    input int asid,
    input int xlat_en
  );
  import "DPI-C" function int mpf_model_epoch();
  import "DPI-C" function void mpf_model_group(
    input longint cycle,
    input int ctx_switch
  );
  import "DPI-C" function void mpf_model_lane(
    input longint pc,
    input int insn,
    input int priv,
    input longint va,
    input longint value
  );
  import "DPI-C" function void mpf_model_group_end();
  import "DPI-C" function int mpf_model_match(
    input int min_epoch,
    input int req_type,
    input longint va_line,
    input int pf_id
  );
  import "DPI-C" function longint mpf_model_counter(input int index);
  import "DPI-C" function longint mpf_model_stat(input int which);
  import "DPI-C" function void mpf_model_dump_missing(input int limit);
  import "DPI-C" function void mpf_model_op_window();
  import "DPI-C" function void mpf_model_ob_check();
  import "DPI-C" function longint mpf_model_ob_check_stat(input int which);
  import "DPI-C" function longint mpf_model_unl_stat(input int which);

  // accuracy monitor of the model, fed with the transfers, feedback and register writes
  import "DPI-C" function void mpf_acc_issue(
    input longint cycle,
    input int req_type,
    input int pf_id
  );
  import "DPI-C" function void mpf_acc_feedback(
    input longint cycle,
    input int pf_id
  );
  import "DPI-C" function void mpf_acc_write(
    input longint cycle,
    input int address,
    input int data
  );
  import "DPI-C" function int mpf_acc_k_limit(input longint cycle);
  import "DPI-C" function int mpf_acc_disabled_within(
    input int pf_id,
    input longint from,
    input longint to
  );
  import "DPI-C" function longint mpf_acc_stat(input int which);
  import "DPI-C" function longint mpf_model_chase_info(input int which);
  import "DPI-C" function longint mpf_model_run_allowance(input longint run);

  localparam int PageR = 1;
  localparam int PageX = 2;
  localparam int PageU = 4;
  localparam int PageC = 8;
  localparam int PageFault = 16;
  localparam int PageUser = PageR | PageU | PageC;

  localparam int MatchNone = 0;
  localparam int MatchExpected = 1;
  localparam int MatchAllowed = 2;

  // model statistics
  localparam int StatExpected = 0;
  localparam int StatMatched = 4;
  localparam int StatAllowed = 8;
  localparam int StatAllowedMatched = 9;
  localparam int StatLSet = 12;
  localparam int StatUnlConsumers = 13;
  localparam int StatOptional = 14;
  localparam int StatFate = 16;
  localparam int StatXlatUnsure = 23;
  localparam int StatOpCount = 24;
  localparam int StatOpCandMin = 25;
  localparam int StatOpCandMax = 26;
  localparam int StatFlips = 27;

  // address-determined check outcomes of expected candidates, as counted by the model
  localparam int FateIssue = 0;
  localparam int FateDisabled = 1;
  localparam int FateXlatOff = 2;
  localparam int FateNoncanon = 3;
  localparam int FateNull = 4;
  localparam int FateFault = 5;
  localparam int FatePerm = 6;

  localparam int CtrlAll = 32'h3f;

  typedef enum int {
    ItemInsn,
    ItemBreak,
    ItemIdle,
    ItemSwitch,
    ItemFlush,
    ItemXlat
  } item_kind_e;

  typedef struct {
    item_kind_e kind;
    longint unsigned pc;
    bit [31:0] insn;
    bit [1:0] priv;
    longint unsigned va;
    longint unsigned value;
    int count;
  } ret_item_t;

  // instruction encoders
  function automatic bit [31:0] enc_i(int opcode, int funct3, int rd, int rs1, int imm);
    return {imm[11:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic bit [31:0] enc_r(int opcode, int funct3, int funct7, int rd, int rs1, int rs2);
    return {funct7[6:0], rs2[4:0], rs1[4:0], funct3[2:0], rd[4:0], opcode[6:0]};
  endfunction

  function automatic bit [31:0] op_ld(int rd, int rs1, int imm);
    return enc_i(7'h03, 3, rd, rs1, imm);
  endfunction

  function automatic bit [31:0] op_lw(int rd, int rs1, int imm);
    return enc_i(7'h03, 2, rd, rs1, imm);
  endfunction

  function automatic bit [31:0] op_lwu(int rd, int rs1, int imm);
    return enc_i(7'h03, 6, rd, rs1, imm);
  endfunction

  function automatic bit [31:0] op_fld(int rd, int rs1, int imm);
    return enc_i(7'h07, 3, rd, rs1, imm);
  endfunction

  function automatic bit [31:0] op_addi(int rd, int rs1, int imm);
    return enc_i(7'h13, 0, rd, rs1, imm);
  endfunction

  function automatic bit [31:0] op_slli(int rd, int rs1, int shamt);
    return enc_i(7'h13, 1, rd, rs1, shamt);
  endfunction

  function automatic bit [31:0] op_add(int rd, int rs1, int rs2);
    return enc_r(7'h33, 0, 0, rd, rs1, rs2);
  endfunction

  function automatic bit [31:0] op_lui(int rd, int imm20);
    return {imm20[19:0], rd[4:0], 7'h37};
  endfunction

  function automatic bit [31:0] op_bne(int rs1, int rs2);
    return enc_r(7'h63, 1, 0, 0, rs1, rs2);
  endfunction

  function automatic bit [31:0] op_nop();
    return op_addi(0, 0, 0);
  endfunction

  function automatic bit is_load_insn(bit [31:0] insn);
    return insn[6:0] == 7'h03 || insn[6:0] == 7'h07;
  endfunction

  function automatic longint unsigned sext48(longint unsigned va);
    return {{16{va[47]}}, va[47:0]};
  endfunction

  // distinct physical page for every (asid, vpn)
  function automatic longint page_ppn(int asid, longint vpn);
    return ((longint'(asid) & 64'hffff) << 28) ^ (vpn & 64'h0fff_ffff) ^ 64'h40_0000_0000;
  endfunction

endpackage
