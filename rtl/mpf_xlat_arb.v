`include "mpf_defs.vh"

module mpf_xlat_arb (
    input wire clk,
    input wire rst_n,
    input wire clear,
    input wire hold,
    input wire ctrl_l1_en,

    // value read candidates from the chain tracker
    input wire                        s_vread_valid,
    input wire [       `MPF_VA_W-1:0] s_vread_va,
    input wire                        s_vread_va_ok,
    input wire [   `MPF_FUNCT3_W-1:0] s_vread_funct3,
    input wire [`MPF_CHASE_IDX_W-1:0] s_vread_owner,
    input wire [`MPF_CHASE_GEN_W-1:0] s_vread_owner_gen,
    input wire [      `MPF_GEN_W-1:0] s_vread_gen,

    // chase consumer candidates
    input wire                    s_chase_valid,
    input wire [   `MPF_VA_W-1:0] s_chase_va,
    input wire                    s_chase_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_chase_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_chase_gen,

    // direct candidates, one lane per link bank
    input wire [             `MPF_REC_LANES-1:0] s_direct_valid,
    input wire [   `MPF_REC_LANES*`MPF_VA_W-1:0] s_direct_va,
    input wire [             `MPF_REC_LANES-1:0] s_direct_va_ok,
    input wire [             `MPF_REC_LANES-1:0] s_direct_canon,
    input wire [             `MPF_REC_LANES-1:0] s_direct_null,
    input wire [`MPF_REC_LANES*`MPF_PF_ID_W-1:0] s_direct_pf_id,
    input wire [  `MPF_REC_LANES*`MPF_GEN_W-1:0] s_direct_gen,

    // stride candidates
    input wire                    s_stride_valid,
    input wire [   `MPF_VA_W-1:0] s_stride_va,
    input wire                    s_stride_va_ok,
    input wire [`MPF_PF_ID_W-1:0] s_stride_pf_id,
    input wire [  `MPF_GEN_W-1:0] s_stride_gen,

    // chosen candidate
    output wire                        m_valid,
    input  wire                        m_pop,
    output wire                        m_pick_vread,
    output wire                        m_pick_chase,
    output wire                        m_pick_direct,
    output wire                        m_pick_stride,
    output wire [ `MPF_REQ_TYPE_W-1:0] m_type,
    output wire [      `MPF_VPN_W-1:0] m_vpn,
    output wire [ `MPF_PAGE_OFF_W-4:0] m_offset,
    output wire                        m_canon,
    output wire                        m_null,
    output wire                        m_cross,
    output wire [    `MPF_PF_ID_W-1:0] m_pf_id,
    output wire [`MPF_CHASE_IDX_W-1:0] m_owner,
    output wire [`MPF_CHASE_GEN_W-1:0] m_owner_gen,
    output wire [      `MPF_GEN_W-1:0] m_gen,

    // arrivals at a full queue, and queue occupancy
    output wire                      vread_drop,
    output wire                      chase_drop,
    output wire [`MPF_REC_LANES-1:0] direct_drop,
    output wire                      stride_drop,
    output wire [               2:0] vread_count,
    output wire [               2:0] chase_count,
    output wire [               2:0] direct_count,
    output wire [               2:0] stride_count
);

  localparam integer VPN_LSB = `MPF_PAGE_OFF_W;
  localparam integer VPN_MSB = `MPF_CANON_MSB;
  localparam integer HIGH_W = `MPF_VA_W - VPN_MSB - 1;

  // candidate word in the source queues
  localparam integer CAND_NULL = VPN_MSB + 1;
  localparam integer CAND_CANON = CAND_NULL + 1;
  localparam integer CAND_CROSS = CAND_CANON + 1;
  localparam integer CAND_OWNER_GEN = CAND_CROSS + 1;
  localparam integer CAND_OWNER = CAND_OWNER_GEN + `MPF_CHASE_GEN_W;
  localparam integer CAND_PF_ID = CAND_OWNER + `MPF_CHASE_IDX_W;
  localparam integer CAND_GEN = CAND_PF_ID + `MPF_PF_ID_W;
  localparam integer CAND_W = CAND_GEN + `MPF_GEN_W;

  localparam integer QUEUE_COUNT_W = $clog2(`MPF_CAND_QUEUE_DEPTH + 1);

  // input word
  function [CAND_W-1:0] pack_cand;
    input [VPN_MSB:0] va;
    input canon;
    input null_page;
    input crossing;
    input [`MPF_PF_ID_W-1:0] pf_id;
    input [`MPF_CHASE_IDX_W-1:0] owner;
    input [`MPF_CHASE_GEN_W-1:0] owner_gen;
    input [`MPF_GEN_W-1:0] gen;
    begin
      pack_cand = {gen, pf_id, owner, owner_gen, crossing, canon, null_page, va};
    end
  endfunction

  // bits 63:47 all equal
  function canonical;
    input [`MPF_VA_W-1:VPN_MSB] high;
    begin
      canonical = (&high) || !(|high);
    end
  endfunction

  // bytes of a value read past its aligned 8-byte word
  function crosses_word;
    input [1:0] size;
    input [2:0] offset;
    begin
      case (size)
        2'd0: crosses_word = 1'b0;
        2'd1: crosses_word = offset == 3'd7;
        2'd2: crosses_word = offset[2] && (offset[1:0] != 2'd0);
        default: crosses_word = offset != 3'd0;
      endcase
    end
  endfunction

  wire [CAND_W-1:0] vread_word;
  wire [CAND_W-1:0] chase_word;
  wire [`MPF_REC_LANES*CAND_W-1:0] direct_word;
  wire [CAND_W-1:0] stride_word;
  wire vread_head_valid;
  wire chase_head_valid;
  wire direct_head_valid;
  wire stride_head_valid;
  wire [CAND_W-1:0] vread_head;
  wire [CAND_W-1:0] chase_head;
  wire [CAND_W-1:0] direct_head;
  wire [CAND_W-1:0] stride_head;
  wire pick_vread;
  wire pick_chase;
  wire pick_direct;
  wire pick_stride;
  wire [CAND_W-1:0] cand;

  // The load sign does not change the bytes read. The high bits of a direct address
  // are checked in the link.
  /* verilator lint_off UNUSEDSIGNAL */
  wire funct3_unused = s_vread_funct3[2];
  wire [`MPF_REC_LANES*HIGH_W-1:0] direct_high_unused;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar g;

  // input words
  assign vread_word = pack_cand(
      s_vread_va[VPN_MSB:0],
      s_vread_va_ok && canonical(
          s_vread_va[`MPF_VA_W-1:VPN_MSB]
      ),
      s_vread_va[VPN_MSB:VPN_LSB] == {`MPF_VPN_W{1'b0}},
      crosses_word(
          s_vread_funct3[1:0], s_vread_va[2:0]
      ),
      {`MPF_PF_ID_W{1'b0}},
      s_vread_owner,
      s_vread_owner_gen,
      s_vread_gen
  );

  assign chase_word = pack_cand(
      s_chase_va[VPN_MSB:0],
      s_chase_va_ok && canonical(
          s_chase_va[`MPF_VA_W-1:VPN_MSB]
      ),
      s_chase_va[VPN_MSB:VPN_LSB] == {`MPF_VPN_W{1'b0}},
      1'b0,
      s_chase_pf_id,
      {`MPF_CHASE_IDX_W{1'b0}},
      {`MPF_CHASE_GEN_W{1'b0}},
      s_chase_gen
  );

  // the link's direct buffer sends its address checks from flops
  generate
    for (g = 0; g < `MPF_REC_LANES; g = g + 1) begin : g_direct_word
      assign direct_high_unused[g*HIGH_W+:HIGH_W] = s_direct_va[g*`MPF_VA_W+VPN_MSB+1+:HIGH_W];
      assign direct_word[g*CAND_W+:CAND_W] = pack_cand(
          s_direct_va[g*`MPF_VA_W+:VPN_MSB+1],
          s_direct_va_ok[g] && s_direct_canon[g],
          s_direct_null[g],
          1'b0,
          s_direct_pf_id[g*`MPF_PF_ID_W+:`MPF_PF_ID_W],
          {`MPF_CHASE_IDX_W{1'b0}},
          {`MPF_CHASE_GEN_W{1'b0}},
          s_direct_gen[g*`MPF_GEN_W+:`MPF_GEN_W]
      );
    end
  endgenerate

  assign stride_word = pack_cand(
      s_stride_va[VPN_MSB:0],
      s_stride_va_ok && canonical(
          s_stride_va[`MPF_VA_W-1:VPN_MSB]
      ),
      s_stride_va[VPN_MSB:VPN_LSB] == {`MPF_VPN_W{1'b0}},
      1'b0,
      s_stride_pf_id,
      {`MPF_CHASE_IDX_W{1'b0}},
      {`MPF_CHASE_GEN_W{1'b0}},
      s_stride_gen
  );

  // source queues
  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (CAND_W),
      .LANES  (1),
      .BYPASS (1),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_vread_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_vread_valid),
      .s_data (vread_word),
      .s_drop (vread_drop),
      .m_valid(vread_head_valid),
      .m_ready(m_pop && pick_vread),
      .m_data (vread_head),
      .count  (vread_count)
  );

  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (CAND_W),
      .LANES  (1),
      .BYPASS (1),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_chase_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_chase_valid),
      .s_data (chase_word),
      .s_drop (chase_drop),
      .m_valid(chase_head_valid),
      .m_ready(m_pop && pick_chase),
      .m_data (chase_head),
      .count  (chase_count)
  );

  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (CAND_W),
      .LANES  (`MPF_REC_LANES),
      .BYPASS (1),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_direct_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_direct_valid),
      .s_data (direct_word),
      .s_drop (direct_drop),
      .m_valid(direct_head_valid),
      .m_ready(m_pop && pick_direct),
      .m_data (direct_head),
      .count  (direct_count)
  );

  mpf_xlat_queue #(
      .DEPTH  (`MPF_CAND_QUEUE_DEPTH),
      .WIDTH  (CAND_W),
      .LANES  (1),
      .BYPASS (1),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_stride_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (clear),
      .s_valid(s_stride_valid),
      .s_data (stride_word),
      .s_drop (stride_drop),
      .m_valid(stride_head_valid),
      .m_ready(m_pop && pick_stride),
      .m_data (stride_head),
      .count  (stride_count)
  );

  // fixed priority, nothing taken in the switch cycle
  assign pick_vread = vread_head_valid;
  assign pick_chase = !vread_head_valid && chase_head_valid;
  assign pick_direct = !vread_head_valid && !chase_head_valid && direct_head_valid;
  assign pick_stride = !vread_head_valid && !chase_head_valid && !direct_head_valid &&
      stride_head_valid;

  assign m_valid = (vread_head_valid || chase_head_valid || direct_head_valid ||
      stride_head_valid) && !hold;

  assign cand = ({CAND_W{pick_vread}} & vread_head) | ({CAND_W{pick_chase}} & chase_head) |
      ({CAND_W{pick_direct}} & direct_head) | ({CAND_W{pick_stride}} & stride_head);

  assign m_pick_vread = pick_vread;
  assign m_pick_chase = pick_chase;
  assign m_pick_direct = pick_direct;
  assign m_pick_stride = pick_stride;
  assign m_type = pick_vread ? `MPF_REQ_VREAD :
      (pick_direct && ctrl_l1_en) ? `MPF_REQ_PF_L1 : `MPF_REQ_PF_L2;
  assign m_vpn = cand[VPN_MSB:VPN_LSB];
  assign m_offset = cand[VPN_LSB-1:3];
  assign m_canon = cand[CAND_CANON];
  assign m_null = cand[CAND_NULL];
  assign m_cross = cand[CAND_CROSS];
  assign m_pf_id = cand[CAND_PF_ID+:`MPF_PF_ID_W];
  assign m_owner = cand[CAND_OWNER+:`MPF_CHASE_IDX_W];
  assign m_owner_gen = cand[CAND_OWNER_GEN+:`MPF_CHASE_GEN_W];
  assign m_gen = cand[CAND_GEN+:`MPF_GEN_W];

endmodule
