`include "mpf_defs.vh"

module tb_dep;

  localparam int LANES = `MPF_LANES;
  localparam int REC = `MPF_REC_LANES;
  localparam int CHAIN_W = 2 + `MPF_HASH_W + `MPF_STAMP_W;
  localparam int W = `MPF_CNT_INC_W;

  typedef struct packed {
    logic valid;
    logic old;
    logic [`MPF_HASH_W-1:0] hash;
    logic [`MPF_STAMP_W-1:0] stamp;
  } chain_t;

  typedef struct {
    logic valid;
    logic [`MPF_HASH_W-1:0] hash;
    logic [`MPF_VA_W-1:0] va;
    logic [`MPF_XLEN-1:0] value;
    logic [`MPF_FUNCT3_W-1:0] funct3;
    logic is_int;
    logic [`MPF_STAMP_W-1:0] stamp;
    logic obs_valid;
    logic [`MPF_HASH_W-1:0] obs_hash;
    logic [`MPF_STAMP_W-1:0] obs_stamp;
  } record_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [LANES-1:0] s_ret_valid;
  logic [LANES*`MPF_VA_W-1:0] s_ret_pc;
  logic [LANES*`MPF_INSN_W-1:0] s_ret_insn;
  logic [LANES*`MPF_PRIV_W-1:0] s_ret_priv;
  logic [LANES*`MPF_VA_W-1:0] s_ret_va;
  logic [LANES*`MPF_XLEN-1:0] s_ret_value;
  logic s_ctx_switch;
  logic m_ctx_switch;
  logic [`MPF_GEN_W-1:0] m_ctx_gen;
  logic [REC-1:0] m_rec_valid;
  logic [REC*`MPF_HASH_W-1:0] m_rec_hash;
  logic [REC*`MPF_VA_W-1:0] m_rec_va;
  logic [REC*`MPF_XLEN-1:0] m_rec_value;
  logic [REC*`MPF_FUNCT3_W-1:0] m_rec_funct3;
  logic [REC-1:0] m_rec_int;
  logic [REC*`MPF_STAMP_W-1:0] m_rec_stamp;
  logic [REC*`MPF_GEN_W-1:0] m_rec_gen;
  logic [REC-1:0] m_rec_obs_valid;
  logic [REC*`MPF_HASH_W-1:0] m_rec_obs_hash;
  logic [REC*`MPF_STAMP_W-1:0] m_rec_obs_stamp;
  logic [REC-1:0] s_csel_flip_valid;
  logic [REC*`MPF_CSEL_IDX_W-1:0] s_csel_flip_index;
  logic [`MPF_NUM_CNT*W-1:0] m_cnt_inc;

  mpf_dep dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_ret_valid      (s_ret_valid),
      .s_ret_pc         (s_ret_pc),
      .s_ret_insn       (s_ret_insn),
      .s_ret_priv       (s_ret_priv),
      .s_ret_va         (s_ret_va),
      .s_ret_value      (s_ret_value),
      .s_ctx_switch     (s_ctx_switch),
      .m_ctx_switch     (m_ctx_switch),
      .m_ctx_gen        (m_ctx_gen),
      .m_rec_valid      (m_rec_valid),
      .m_rec_hash       (m_rec_hash),
      .m_rec_va         (m_rec_va),
      .m_rec_value      (m_rec_value),
      .m_rec_funct3     (m_rec_funct3),
      .m_rec_int        (m_rec_int),
      .m_rec_stamp      (m_rec_stamp),
      .m_rec_gen        (m_rec_gen),
      .m_rec_obs_valid  (m_rec_obs_valid),
      .m_rec_obs_hash   (m_rec_obs_hash),
      .m_rec_obs_stamp  (m_rec_obs_stamp),
      .s_csel_flip_valid(s_csel_flip_valid),
      .s_csel_flip_index(s_csel_flip_index),
      .m_cnt_inc        (m_cnt_inc)
  );

  always #1 clk = ~clk;

  // reference model
  chain_t ref_dt[32][2];
  chain_t ref_dt_before[32][2];
  logic [`MPF_STAMP_W-1:0] ref_stamp;
  logic [`MPF_GEN_W-1:0] ref_gen;
  logic [`MPF_CSEL_ENTRIES-1:0] ref_csel;
  record_t exp_rec[REC];
  logic exp_switch;
  logic [W-1:0] exp_loads;
  logic [W-1:0] exp_records;
  logic [W-1:0] exp_dropped;

  int checks;
  int errors;
  int observations;
  int old_chains_seen;
  int second_chains_seen;

  function automatic logic [`MPF_HASH_W-1:0] pc_hash(logic [63:0] pc);
    logic [15:0] folded;
    folded = pc[17:2] ^ pc[33:18] ^ {pc[1], 1'b0, pc[47:34]};
    return folded;
  endfunction

  // a ranks above b: young over old, then smaller age behind the counter after the group, then hash
  function automatic bit ranks_above(chain_t a, chain_t b, logic [`MPF_STAMP_W-1:0] counter);
    logic [`MPF_STAMP_W-1:0] age_a;
    logic [`MPF_STAMP_W-1:0] age_b;
    if (!a.old && b.old) return 1'b1;
    if (a.old && !b.old) return 1'b0;
    age_a = counter - a.stamp;
    age_b = counter - b.stamp;
    if (age_a != age_b) return age_a < age_b;
    return a.hash > b.hash;
  endfunction

  function automatic void pick_two(input chain_t pool[$], input logic [`MPF_STAMP_W-1:0] counter,
                                   output chain_t first, output chain_t next);
    chain_t kept[$];
    int match;
    kept = {};
    foreach (pool[n]) begin
      if (!pool[n].valid) continue;
      match = -1;
      foreach (kept[m]) begin
        if (kept[m].hash == pool[n].hash && kept[m].stamp == pool[n].stamp) match = m;
      end
      if (match < 0) kept.push_back(pool[n]);
      else if (ranks_above(pool[n], kept[match], counter)) kept[match] = pool[n];
    end
    first = '0;
    next  = '0;
    foreach (kept[m]) if (!first.valid || ranks_above(kept[m], first, counter)) first = kept[m];
    foreach (kept[m]) begin
      if (kept[m] == first) continue;
      if (!next.valid || ranks_above(kept[m], next, counter)) next = kept[m];
    end
  endfunction

  typedef enum {
    K_NONE,
    K_INT_LOAD,
    K_FP_LOAD,
    K_ARITH2,
    K_ARITH1,
    K_NLD
  } kind_t;

  function automatic kind_t classify(logic [31:0] insn);
    logic [6:0] opcode;
    logic [2:0] funct3;
    logic [4:0] funct5;
    opcode = insn[6:0];
    funct3 = insn[14:12];
    funct5 = insn[31:27];
    case (opcode)
      7'b0000011: return funct3 <= 3'd6 ? K_INT_LOAD : K_NONE;
      7'b0000111: return (funct3 == 3'd2 || funct3 == 3'd3) ? K_FP_LOAD : K_NONE;
      7'b0110011, 7'b0111011: return K_ARITH2;
      7'b0010011, 7'b0011011: return K_ARITH1;
      7'b0110111, 7'b0010111, 7'b1101111, 7'b1100111, 7'b1110011, 7'b0101111: return K_NLD;
      7'b1010011: begin
        if (funct5 == 5'b10100 || funct5 == 5'b11000 || funct5 == 5'b11100) return K_NLD;
        return K_NONE;
      end
      default: return K_NONE;
    endcase
  endfunction

  task automatic model_reset();
    for (int r = 0; r < 32; r++) begin
      ref_dt[r][0] = '0;
      ref_dt[r][1] = '0;
    end
    ref_dt_before = ref_dt;
    ref_stamp = '0;
    ref_gen = '0;
    ref_csel = '0;
    exp_switch = 1'b0;
    exp_loads = '0;
    exp_records = '0;
    exp_dropped = '0;
    for (int k = 0; k < REC; k++) exp_rec[k] = '{default: '0};
  endtask

  task automatic model_step();
    logic [`MPF_STAMP_W-1:0] stamp_after;
    logic [1:0] quarter;
    int stamped;
    int user_loads;
    logic [31:0] insn;
    logic [63:0] pc;
    logic user;
    kind_t kind;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    chain_t pool[$];
    chain_t first;
    chain_t next;
    chain_t pick;
    logic select;

    if (!rst_n) begin
      model_reset();
      return;
    end

    ref_dt_before = ref_dt;

    for (int k = 0; k < REC; k++) begin
      if (s_csel_flip_valid[k]) begin
        ref_csel[s_csel_flip_index[k*`MPF_CSEL_IDX_W+:`MPF_CSEL_IDX_W]] ^= 1'b1;
      end
    end

    exp_switch = s_ctx_switch;
    if (s_ctx_switch) begin
      ref_gen++;
      for (int r = 0; r < 32; r++) begin
        ref_dt[r][0] = '0;
        ref_dt[r][1] = '0;
      end
    end

    // old marking when the counter enters a new quarter
    stamped = 0;
    for (int l = 0; l < LANES; l++) begin
      insn = s_ret_insn[l*32+:32];
      if (s_ret_valid[l] && s_ret_priv[l*2+:2] == `MPF_PRIV_U && classify(
              insn
          ) == K_INT_LOAD && insn[11:7] != 0)
        stamped++;
    end
    stamp_after = ref_stamp + stamped[`MPF_STAMP_W-1:0];
    if (stamp_after[9:8] != ref_stamp[9:8]) begin
      quarter = stamp_after[9:8] + 2'd2;
      for (int r = 1; r < 32; r++) begin
        for (int c = 0; c < 2; c++) begin
          if (ref_dt[r][c].valid && ref_dt[r][c].stamp[9:8] == quarter) ref_dt[r][c].old = 1'b1;
        end
      end
    end

    for (int k = 0; k < REC; k++) exp_rec[k] = '{default: '0};
    user_loads = 0;

    for (int l = 0; l < LANES; l++) begin
      if (!s_ret_valid[l]) continue;
      insn = s_ret_insn[l*32+:32];
      pc   = s_ret_pc[l*64+:64];
      user = s_ret_priv[l*2+:2] == `MPF_PRIV_U;
      kind = classify(insn);
      rd   = insn[11:7];
      rs1  = insn[19:15];
      rs2  = insn[24:20];

      if (user && (kind == K_INT_LOAD || kind == K_FP_LOAD)) begin
        if (user_loads < REC) begin
          exp_rec[user_loads].valid = 1'b1;
          exp_rec[user_loads].hash = pc_hash(pc);
          exp_rec[user_loads].va = s_ret_va[l*64+:64];
          exp_rec[user_loads].value = s_ret_value[l*64+:64];
          exp_rec[user_loads].funct3 = insn[14:12];
          exp_rec[user_loads].is_int = kind == K_INT_LOAD;
          exp_rec[user_loads].stamp = ref_stamp + ((kind == K_INT_LOAD && rd != 0) ? 1 : 0);
          select = ref_csel[8'(pc_hash(pc))];
          pick = '0;
          if (rs1 != 0) begin
            pick = ref_dt[rs1][0];
            if ((select && ref_dt[rs1][1].valid) || !ref_dt[rs1][0].valid) pick = ref_dt[rs1][1];
          end
          exp_rec[user_loads].obs_valid = pick.valid;
          exp_rec[user_loads].obs_hash  = pick.hash;
          exp_rec[user_loads].obs_stamp = pick.stamp;
        end
        user_loads++;
      end

      if (rd == 0) continue;
      case (kind)
        K_INT_LOAD: begin
          if (user) begin
            ref_stamp++;
            ref_dt[rd][0] = '{valid: 1'b1, old: 1'b0, hash: pc_hash(pc), stamp: ref_stamp};
            ref_dt[rd][1] = '0;
          end else begin
            ref_dt[rd][0] = '0;
            ref_dt[rd][1] = '0;
          end
        end
        K_ARITH1, K_ARITH2: begin
          pool = {};
          if (rs1 != 0) begin
            pool.push_back(ref_dt[rs1][0]);
            pool.push_back(ref_dt[rs1][1]);
          end
          if (kind == K_ARITH2 && rs2 != 0) begin
            pool.push_back(ref_dt[rs2][0]);
            pool.push_back(ref_dt[rs2][1]);
          end
          pick_two(pool, stamp_after, first, next);
          ref_dt[rd][0] = first;
          ref_dt[rd][1] = next;
          if (next.valid) second_chains_seen++;
        end
        K_NLD: begin
          ref_dt[rd][0] = '0;
          ref_dt[rd][1] = '0;
        end
        default: ;
      endcase
    end

    exp_loads   = W'(user_loads);
    exp_records = W'(user_loads > REC ? REC : user_loads);
    exp_dropped = exp_loads - exp_records;
  endtask

  task automatic expect_equal(string what, logic [127:0] got, logic [127:0] want);
    checks++;
    if (got !== want) begin
      errors++;
      if (errors <= 20)
        $display("mismatch %s: got %0h expected %0h at %0t", what, got, want, $time);
    end
  endtask

  task automatic check_outputs();
    logic [`MPF_NUM_CNT*W-1:0] want_cnt;
    chain_t got;
    want_cnt = '0;
    want_cnt[`MPF_CNT_LOADS*W+:W] = exp_loads;
    want_cnt[`MPF_CNT_RECORDS*W+:W] = exp_records;
    want_cnt[`MPF_CNT_DROP_RECORD*W+:W] = exp_dropped;
    expect_equal("counts", 128'(m_cnt_inc), 128'(want_cnt));
    expect_equal("ctx_switch", m_ctx_switch, exp_switch);
    expect_equal("ctx_gen", m_ctx_gen, ref_gen);
    for (int k = 0; k < REC; k++) begin
      expect_equal($sformatf("rec%0d valid", k), m_rec_valid[k], exp_rec[k].valid);
      if (exp_rec[k].valid) begin
        expect_equal($sformatf("rec%0d hash", k), m_rec_hash[k*16+:16], exp_rec[k].hash);
        expect_equal($sformatf("rec%0d va", k), m_rec_va[k*64+:64], exp_rec[k].va);
        expect_equal($sformatf("rec%0d value", k), m_rec_value[k*64+:64], exp_rec[k].value);
        expect_equal($sformatf("rec%0d funct3", k), m_rec_funct3[k*3+:3], exp_rec[k].funct3);
        expect_equal($sformatf("rec%0d int", k), m_rec_int[k], exp_rec[k].is_int);
        expect_equal($sformatf("rec%0d stamp", k), m_rec_stamp[k*10+:10], exp_rec[k].stamp);
        expect_equal($sformatf("rec%0d gen", k), m_rec_gen[k*`MPF_GEN_W+:`MPF_GEN_W], ref_gen);
        expect_equal($sformatf("rec%0d obs valid", k), m_rec_obs_valid[k], exp_rec[k].obs_valid);
        if (exp_rec[k].obs_valid) begin
          observations++;
          expect_equal($sformatf("rec%0d obs hash", k), m_rec_obs_hash[k*16+:16],
                       exp_rec[k].obs_hash);
          expect_equal($sformatf("rec%0d obs stamp", k), m_rec_obs_stamp[k*10+:10],
                       exp_rec[k].obs_stamp);
        end
      end
    end

    // table contents after the previous group
    for (int r = 1; r < 32; r++) begin
      for (int c = 0; c < 2; c++) begin
        got = c == 0 ? dut.dt_chain0_reg[(r-1)*CHAIN_W+:CHAIN_W] :
            dut.dt_chain1_reg[(r-1)*CHAIN_W+:CHAIN_W];
        expect_equal($sformatf("x%0d chain%0d valid", r, c), got.valid, ref_dt_before[r][c].valid);
        if (ref_dt_before[r][c].valid) begin
          if (ref_dt_before[r][c].old) old_chains_seen++;
          expect_equal($sformatf("x%0d chain%0d", r, c), got, ref_dt_before[r][c]);
        end
      end
    end
  endtask

  task automatic idle_inputs();
    s_ret_valid = '0;
    s_ret_pc = '0;
    s_ret_insn = '0;
    s_ret_priv = '0;
    s_ret_va = '0;
    s_ret_value = '0;
    s_ctx_switch = 1'b0;
    s_csel_flip_valid = '0;
    s_csel_flip_index = '0;
  endtask

  // one edge: the model follows the group the DUT registers, then the outputs are checked
  task automatic step();
    @(posedge clk);
    model_step();
    @(negedge clk);
    check_outputs();
  endtask

  task automatic reset_block(int cycles);
    rst_n = 1'b0;
    repeat (cycles) step();
    rst_n = 1'b1;
  endtask

  // instruction encodings
  function automatic logic [31:0] enc_load(logic [4:0] rd, logic [4:0] rs1, logic [2:0] funct3);
    return {12'h010, rs1, funct3, rd, 7'b0000011};
  endfunction

  function automatic logic [31:0] enc_op(logic [4:0] rd, logic [4:0] rs1, logic [4:0] rs2);
    return {7'b0000000, rs2, rs1, 3'b000, rd, 7'b0110011};
  endfunction

  function automatic logic [31:0] enc_addi(logic [4:0] rd, logic [4:0] rs1);
    return {12'h008, rs1, 3'b000, rd, 7'b0010011};
  endfunction

  task automatic set_lane(int l, logic [31:0] insn, logic [63:0] pc, logic [1:0] priv);
    s_ret_valid[l] = 1'b1;
    s_ret_insn[l*32+:32] = insn;
    s_ret_pc[l*64+:64] = pc;
    s_ret_priv[l*2+:2] = priv;
    s_ret_va[l*64+:64] = {$urandom, $urandom};
    s_ret_value[l*64+:64] = {$urandom, $urandom};
  endtask

  // random traffic
  logic [63:0] pc_pool[32];

  function automatic logic [4:0] pick_rd();
    int roll;
    roll = $urandom_range(0, 999);
    if (roll < 30) return 5'd0;
    if (roll < 985) return 5'($urandom_range(1, 12));
    return 5'($urandom_range(13, 31));
  endfunction

  function automatic logic [4:0] pick_rs();
    int roll;
    roll = $urandom_range(0, 99);
    if (roll < 5) return 5'd0;
    if (roll < 70) return 5'($urandom_range(1, 12));
    return 5'($urandom_range(13, 31));
  endfunction

  function automatic logic [31:0] random_insn();
    int roll;
    logic [4:0] rd;
    logic [4:0] rs1;
    logic [4:0] rs2;
    logic [31:0] noise;
    rd = pick_rd();
    rs1 = pick_rs();
    rs2 = pick_rs();
    noise = $urandom;
    roll = $urandom_range(0, 99);
    if (roll < 28) return {noise[31:20], rs1, 3'($urandom_range(0, 7)), rd, 7'b0000011};
    if (roll < 33) return {noise[31:20], rs1, 3'($urandom_range(1, 4)), rd, 7'b0000111};
    if (roll < 48)
      return {
        ($urandom_range(0, 2) == 0) ? 7'b0000001 : 7'b0000000,
        rs2,
        rs1,
        noise[14:12],
        rd,
        7'b0110011
      };
    if (roll < 52) return {7'b0000001, rs2, rs1, noise[14:12], rd, 7'b0111011};
    if (roll < 66) return {noise[31:20], rs1, noise[14:12], rd, 7'b0010011};
    if (roll < 69) return {noise[31:20], rs1, noise[14:12], rd, 7'b0011011};
    if (roll < 71) return {noise[31:12], rd, 7'b0110111};
    if (roll < 73) return {noise[31:12], rd, 7'b0010111};
    if (roll < 75) return {noise[31:12], rd, 7'b1101111};
    if (roll < 77) return {noise[31:20], rs1, 3'b000, rd, 7'b1100111};
    if (roll < 79) return {noise[31:20], rs1, noise[14:12], rd, 7'b1110011};
    if (roll < 81) return {noise[31:27], 2'b00, rs2, rs1, 3'b011, rd, 7'b0101111};
    if (roll < 85) return {noise[31:15], noise[14:12], rd, 7'b1010011};
    if (roll < 90) return {noise[31:25], rs2, rs1, noise[14:12], noise[11:7], 7'b0100011};
    if (roll < 95) return {noise[31:25], rs2, rs1, noise[14:12], noise[11:7], 7'b1100011};
    if (roll < 97) return {noise[31:12], rd, 7'b0001111};
    return noise;
  endfunction

  task automatic random_inputs(int valid_pct, int switch_per_mille);
    logic [1:0] privs[4] = '{2'b00, 2'b00, 2'b01, 2'b11};
    idle_inputs();
    for (int l = 0; l < LANES; l++) begin
      if ($urandom_range(0, 99) < valid_pct) begin
        set_lane(l, random_insn(), ($urandom_range(0, 9
                 ) == 0) ? {$urandom, $urandom} : pc_pool[$urandom_range(0, 31)], ($urandom_range(
                 0, 9) < 8) ? 2'b00 : privs[$urandom_range(0, 3)]);
      end
    end
    s_ctx_switch = $urandom_range(0, 999) < switch_per_mille;
    for (int k = 0; k < REC; k++) begin
      s_csel_flip_valid[k] = $urandom_range(0, 99) < 6;
      s_csel_flip_index[k*8+:8] = pc_hash(pc_pool[$urandom_range(0, 31)]) & 16'hff;
    end
    if ($urandom_range(0, 1) == 0) s_csel_flip_index[15:8] = s_csel_flip_index[7:0];
  endtask

  // results
  int passed;
  int failed;

  task automatic finish_test(string name, int min_checks);
    if (errors == 0 && checks >= min_checks) begin
      passed++;
      $display("PASS %s (%0d checks, %0d observations, %0d old chains, %0d second chains)", name,
               checks, observations, old_chains_seen, second_chains_seen);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors, %0d checks)", name, errors, checks);
    end
  endtask

  task automatic start_test();
    checks = 0;
    errors = 0;
    observations = 0;
    old_chains_seen = 0;
    second_chains_seen = 0;
    idle_inputs();
    reset_block(2);
  endtask

  // lane 0 loads, lanes 1 and 2 compute from it, lane 3 loads through the result
  task automatic test_four_lane_chain();
    logic [63:0] pc0 = 64'h0000_1234_5678_9a40;
    logic [63:0] pc3 = 64'h0000_0000_4000_0010;
    logic [ 9:0] stamp0;
    start_test();
    idle_inputs();
    set_lane(0, enc_load(5'd9, 5'd2, 3'd3), 64'h0000_0000_0001_0000, 2'b00);
    step();
    idle_inputs();
    stamp0 = ref_stamp + 1;
    set_lane(0, enc_load(5'd5, 5'd1, 3'd3), pc0, 2'b00);
    set_lane(1, enc_op(5'd6, 5'd5, 5'd9), 64'h1004, 2'b00);
    set_lane(2, enc_addi(5'd8, 5'd6), 64'h1008, 2'b00);
    set_lane(3, enc_load(5'd10, 5'd8, 3'd3), pc3, 2'b00);
    step();
    expect_equal("chain obs valid", m_rec_obs_valid[1], 1'b1);
    expect_equal("chain obs hash", m_rec_obs_hash[16+:16], pc_hash(pc0));
    expect_equal("chain obs stamp", m_rec_obs_stamp[10+:10], stamp0);
    idle_inputs();
    set_lane(2, enc_load(5'd11, 5'd8, 3'd3), pc3, 2'b00);
    s_csel_flip_valid[0]   = 1'b1;
    s_csel_flip_index[7:0] = pc_hash(pc3) & 16'hff;
    step();
    expect_equal("second chain obs hash", m_rec_obs_hash[0+:16], pc_hash(64'h0000_0000_0001_0000));
    idle_inputs();
    step();
    finish_test("four_lane_chain", 100);
  endtask

  // a switch clears the table before the group of the same cycle
  task automatic test_switch_with_group();
    logic [63:0] pc_producer = 64'h0000_0000_0002_0000;
    logic [ 9:0] stamp_next;
    start_test();
    idle_inputs();
    set_lane(0, enc_load(5'd5, 5'd1, 3'd3), pc_producer, 2'b00);
    step();
    idle_inputs();
    stamp_next   = ref_stamp + 1;
    s_ctx_switch = 1'b1;
    set_lane(0, enc_load(5'd6, 5'd5, 3'd3), 64'h0000_0000_0002_0100, 2'b00);
    set_lane(1, enc_load(5'd7, 5'd6, 3'd3), 64'h0000_0000_0002_0200, 2'b00);
    step();
    expect_equal("switch gen", m_rec_gen[`MPF_GEN_W-1:0], `MPF_GEN_W'd1);
    expect_equal("switch cleared obs", m_rec_obs_valid[0], 1'b0);
    expect_equal("switch own group obs", m_rec_obs_valid[1], 1'b1);
    expect_equal("switch own group stamp", m_rec_obs_stamp[10+:10], stamp_next);
    idle_inputs();
    s_ctx_switch = 1'b1;
    step();
    idle_inputs();
    step();
    expect_equal("two switches", m_ctx_gen, `MPF_GEN_W'd2);
    finish_test("switch_with_group", 100);
  endtask

  // a young and an old chain with one hash and stamp count once
  task automatic test_old_duplicate();
    logic [63:0] pc_p = 64'h0000_0000_0003_0040;
    start_test();
    idle_inputs();
    set_lane(0, enc_load(5'd30, 5'd1, 3'd3), pc_p, 2'b00);
    set_lane(1, enc_load(5'd29, 5'd1, 3'd3), pc_p + 4, 2'b00);
    set_lane(2, enc_op(5'd28, 5'd29, 5'd30), pc_p + 8, 2'b00);
    step();
    // 1022 more stamps so that the next load of pc_p repeats the stamp of x30
    for (int n = 0; n < 1022; n++) begin
      idle_inputs();
      set_lane(0, enc_load(5'd3, 5'd2, 3'd3), 64'h0000_0000_0004_0000, 2'b00);
      step();
    end
    idle_inputs();
    set_lane(0, enc_load(5'd5, 5'd1, 3'd3), pc_p, 2'b00);
    set_lane(1, enc_op(5'd6, 5'd5, 5'd30), pc_p + 12, 2'b00);
    set_lane(2, enc_op(5'd7, 5'd5, 5'd28), pc_p + 16, 2'b00);
    set_lane(3, enc_load(5'd8, 5'd6, 3'd3), pc_p + 20, 2'b00);
    step();
    idle_inputs();
    step();
    expect_equal("x30 old", ref_dt[30][0].old, 1'b1);
    expect_equal("x6 single chain", ref_dt[6][1].valid, 1'b0);
    expect_equal("x7 two chains", ref_dt[7][1].valid, 1'b1);
    finish_test("old_duplicate", 1000);
  endtask

  task automatic test_random(int seed, int cycles);
    int dummy;
    start_test();
    dummy = $urandom(seed);
    for (int n = 0; n < 32; n++) begin
      pc_pool[n] = {16'h0, $urandom, 14'($urandom), 2'b00};
      if (n >= 24) pc_pool[n] = pc_pool[n-8] ^ 64'h4_0004;
    end
    for (int n = 0; n < cycles; n++) begin
      random_inputs(85, 2);
      if ($urandom_range(0, 9999) < 3) begin
        reset_block($urandom_range(1, 3));
      end else begin
        step();
      end
    end
    idle_inputs();
    step();
    finish_test($sformatf("random_seed%0d", seed), cycles * 50);
  endtask

  initial begin
    passed = 0;
    failed = 0;
    idle_inputs();
    model_reset();
    @(negedge clk);
    test_four_lane_chain();
    test_switch_with_group();
    test_old_duplicate();
    test_random(1, 20000);
    test_random(2, 20000);
    test_random(3, 20000);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
