`include "mpf_defs.vh"

module mpf_xlat_check (
    // control
    input wire                  ctrl_en,
    input wire                  ctrl_stride_en,
    input wire                  ctrl_direct_en,
    input wire                  ctrl_chase_en,
    input wire [`MPF_GEN_W-1:0] ctx_gen,
    input wire                  xlat_en,

    // chosen candidate
    input wire                  cand_valid,
    input wire                  pick_vread,
    input wire                  pick_chase,
    input wire                  pick_direct,
    input wire                  pick_stride,
    input wire [`MPF_GEN_W-1:0] cand_gen,
    input wire                  cand_link,
    input wire                  cand_canon,
    input wire                  cand_null,
    input wire                  cand_cross,

    // link disable answer, micro-TLB lookup, room downstream
    input wire s_dis_disabled,
    input wire tlb_hit,
    input wire tlb_fault,
    input wire tlb_perm,
    input wire missq_full,
    input wire out_free,
    input wire replay_take,

    // outcome
    output wire                   check_stale,
    output wire                   check_disabled,
    output wire                   check_xlat_off,
    output wire                   check_noncanon,
    output wire                   check_null,
    output wire                   check_cross,
    output wire                   check_fault,
    output wire                   check_perm,
    output wire                   check_missq,
    output wire                   check_park,
    output wire                   check_drop,
    output wire                   check_take,
    output wire                   check_pop,
    output reg  [`MPF_NOTE_W-1:0] check_reason
);

  wire gen_ok;
  wire enable_ok;
  wire canon_ok;
  wire page_ok;
  wire word_ok;
  wire pre_ok;
  wire check_forward;

  // checks in order
  assign gen_ok = cand_gen == ctx_gen;
  assign enable_ok = ctrl_en &&
      (((pick_vread || pick_chase) && ctrl_chase_en) || (pick_direct && ctrl_direct_en) ||
       (pick_stride && ctrl_stride_en)) &&
      !((pick_chase || pick_direct) && cand_link && s_dis_disabled);
  assign canon_ok = cand_canon;
  assign page_ok = !cand_null;
  assign word_ok = !cand_cross;

  assign check_stale = cand_valid && !gen_ok;
  assign check_disabled = cand_valid && gen_ok && !enable_ok;
  assign check_xlat_off = cand_valid && gen_ok && enable_ok && !xlat_en;
  assign check_noncanon = cand_valid && gen_ok && enable_ok && xlat_en && !canon_ok;
  assign check_null = cand_valid && gen_ok && enable_ok && xlat_en && canon_ok && !page_ok;
  assign check_cross = cand_valid && gen_ok && enable_ok && xlat_en && canon_ok && page_ok &&
      !word_ok;
  assign pre_ok = cand_valid && gen_ok && enable_ok && xlat_en && canon_ok && page_ok && word_ok;
  assign check_fault = pre_ok && tlb_hit && tlb_fault;
  assign check_perm = pre_ok && tlb_hit && !tlb_fault && !tlb_perm;
  assign check_missq = pre_ok && !tlb_hit && missq_full;
  assign check_forward = pre_ok && tlb_hit && !tlb_fault && tlb_perm;
  assign check_park = pre_ok && !tlb_hit && !missq_full;
  assign check_drop = cand_valid && !check_forward && !check_park;

  // a hit waits in its queue while the output register is taken
  assign check_take = check_forward && out_free && !replay_take;
  assign check_pop = cand_valid && (!check_forward || check_take);

  always @* begin
    check_reason = `MPF_NOTE_OTHER;
    if (check_noncanon) begin
      check_reason = `MPF_NOTE_NONCANON;
    end else if (check_null) begin
      check_reason = `MPF_NOTE_NULL;
    end else if (check_cross) begin
      check_reason = `MPF_NOTE_CROSS;
    end else if (check_fault) begin
      check_reason = `MPF_NOTE_FAULT;
    end else if (check_perm) begin
      check_reason = `MPF_NOTE_PERM;
    end
  end

endmodule
