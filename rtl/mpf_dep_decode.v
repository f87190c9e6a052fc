`include "mpf_defs.vh"

module mpf_dep_decode (
    input wire                   valid,
    input wire [`MPF_INSN_W-1:0] insn,
    input wire [`MPF_PRIV_W-1:0] priv,

    output reg  [              1:0] cls,
    output wire [   `MPF_REG_W-1:0] rd,
    output wire [   `MPF_REG_W-1:0] rs1,
    output wire [   `MPF_REG_W-1:0] rs2,
    output reg                      use_rs1,
    output reg                      use_rs2,
    output reg                      user_load,
    output reg                      chain_load,
    output wire [`MPF_FUNCT3_W-1:0] funct3
);

  localparam [1:0] CLS_NONE = 2'd0;
  localparam [1:0] CLS_LOAD = 2'd1;
  localparam [1:0] CLS_ALU = 2'd2;
  localparam [1:0] CLS_NLD = 2'd3;

  localparam [6:0] OPC_LOAD = 7'b0000011;
  localparam [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam [6:0] OPC_OP_IMM = 7'b0010011;
  localparam [6:0] OPC_AUIPC = 7'b0010111;
  localparam [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam [6:0] OPC_AMO = 7'b0101111;
  localparam [6:0] OPC_OP = 7'b0110011;
  localparam [6:0] OPC_LUI = 7'b0110111;
  localparam [6:0] OPC_OP_32 = 7'b0111011;
  localparam [6:0] OPC_OP_FP = 7'b1010011;
  localparam [6:0] OPC_JALR = 7'b1100111;
  localparam [6:0] OPC_JAL = 7'b1101111;
  localparam [6:0] OPC_SYSTEM = 7'b1110011;

  // funct5 of OP-FP instructions that write an integer register
  localparam [4:0] FP_CMP = 5'b10100;
  localparam [4:0] FP_CVT_TO_INT = 5'b11000;
  localparam [4:0] FP_MV_TO_INT = 5'b11100;

  wire [6:0] opcode = insn[6:0];
  wire [4:0] fp_funct5 = insn[31:27];
  // the format field does not change which register file is written
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] fp_format = insn[26:25];
  /* verilator lint_on UNUSEDSIGNAL */
  wire user = priv == `MPF_PRIV_U;
  wire int_load = opcode == OPC_LOAD && funct3 != 3'd7;
  wire fp_load = opcode == OPC_LOAD_FP && (funct3 == 3'd2 || funct3 == 3'd3);
  wire fp_to_int = fp_funct5 == FP_CMP || fp_funct5 == FP_CVT_TO_INT || fp_funct5 == FP_MV_TO_INT;

  assign rd     = insn[11:7];
  assign rs1    = insn[19:15];
  assign rs2    = insn[24:20];
  assign funct3 = insn[14:12];

  always @* begin
    cls     = CLS_NONE;
    use_rs1 = 1'b0;
    use_rs2 = 1'b0;
    case (opcode)
      OPC_LOAD: begin
        if (int_load) begin
          cls     = user ? CLS_LOAD : CLS_NLD;
          use_rs1 = 1'b1;
        end
      end
      OPC_LOAD_FP:                                                use_rs1 = fp_load;
      OPC_OP, OPC_OP_32: begin
        cls     = CLS_ALU;
        use_rs1 = 1'b1;
        use_rs2 = 1'b1;
      end
      OPC_OP_IMM, OPC_OP_IMM_32: begin
        cls     = CLS_ALU;
        use_rs1 = 1'b1;
      end
      OPC_LUI, OPC_AUIPC, OPC_JAL, OPC_JALR, OPC_SYSTEM, OPC_AMO: cls = CLS_NLD;
      OPC_OP_FP: begin
        if (fp_to_int) begin
          cls = CLS_NLD;
        end
      end
      default:                                                    cls = CLS_NONE;
    endcase

    if (!valid) begin
      cls     = CLS_NONE;
      use_rs1 = 1'b0;
      use_rs2 = 1'b0;
    end

    user_load  = valid && user && (int_load || fp_load);
    chain_load = cls == CLS_LOAD && rd != 0;
  end

endmodule
