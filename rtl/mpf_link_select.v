`include "mpf_defs.vh"

// Observations of the op in the second stage of one link bank: its own
// observation when it pairs with the entry's stamp, then the newest the OB
// selected among those of that stamp, the entries the op frees and the purge
// count
module mpf_link_select (
    input wire                    op,
    input wire                    hit,
    input wire [ `MPF_HASH_W-1:0] hash,
    input wire [   `MPF_VA_W-1:0] va,
    input wire [`MPF_STAMP_W-1:0] last_stamp,
    input wire                    self_valid,
    input wire [`MPF_STAMP_W-1:0] self_stamp,

    input wire [              `MPF_OB_ENTRIES:0] ob_cand,
    input wire [            `MPF_LINK_SLOTS-1:0] ob_sel_valid,
    input wire [`MPF_LINK_SLOTS*`MPF_HASH_W-1:0] ob_sel_cons_hash,
    input wire [  `MPF_LINK_SLOTS*`MPF_VA_W-1:0] ob_sel_va,

    output wire [            `MPF_LINK_SLOTS-1:0] obs_apply,
    output wire [`MPF_LINK_SLOTS*`MPF_HASH_W-1:0] obs_hash,
    output wire [  `MPF_LINK_SLOTS*`MPF_VA_W-1:0] obs_va,
    output wire [                            4:0] purge_count,
    output wire [              `MPF_OB_ENTRIES:0] ob_remove
);

  localparam integer S = `MPF_LINK_SLOTS;
  localparam integer N = `MPF_OB_ENTRIES;
  localparam integer HW = `MPF_HASH_W;
  localparam integer VW = `MPF_VA_W;

  reg self_apply;
  reg [S-1:0] obs_valid;
  reg [S*HW-1:0] obs_hash_c;
  reg [S*VW-1:0] obs_va_c;
  reg [S-1:0] obs_apply_c;
  reg [2:0] first_count;
  reg [2:0] ob_applied;
  reg [4:0] cand_count;
  reg [4:0] purge_c;

  always @(*) begin : p_obs_valid
    integer i;
    integer c;

    // every OB observation offered has the entry's stamp, and the
    // self-observation goes first only when it has it too
    self_apply = self_valid && self_stamp == last_stamp;
    if (self_apply) begin
      obs_valid  = {ob_sel_valid[S-2:0], 1'b1};
      obs_hash_c = {ob_sel_cons_hash[(S-1)*HW-1:0], hash};
      obs_va_c   = {ob_sel_va[(S-1)*VW-1:0], va};
    end else begin
      obs_valid  = ob_sel_valid;
      obs_hash_c = ob_sel_cons_hash;
      obs_va_c   = ob_sel_va;
    end
    obs_apply_c = {S{hit}} & obs_valid;

    // every visible observation that is not applied is purged, an unpaired
    // self-observation included, and the applied ones sit in distinct
    // candidate entries, so counting them is enough
    first_count = 3'd0;
    for (c = 0; c < S - 1; c = c + 1) begin
      first_count = first_count + {2'd0, ob_sel_valid[c]};
    end
    ob_applied = !hit ? 3'd0 : (self_apply ? first_count : first_count + {2'd0, ob_sel_valid[S-1]});
    cand_count = 5'd0;
    for (i = 0; i <= N; i = i + 1) begin
      cand_count = cand_count + {4'd0, ob_cand[i]};
    end
    cand_count = cand_count - {2'd0, ob_applied} + {4'd0, self_valid && !(hit && self_apply)};

    // an op that misses its tag purges all it sees, because no later op could
    // apply an observation older than its record
    purge_c = op ? cand_count : 5'd0;
  end

  assign obs_apply = obs_apply_c;
  assign obs_hash = obs_hash_c;
  assign obs_va = obs_va_c;
  assign purge_count = purge_c;
  assign ob_remove = op ? ob_cand : {(N + 1) {1'b0}};

endmodule
