// Operation decoder

`include "cor_assert.svh"

module cor_decoder
  import cor_pkg::*;
#(
    parameter int unsigned NUM_REGS = 64
) (
    input  word_t instr_i,
    output dec_t  dec_o
);

  localparam int unsigned REG_SPACE = 2 ** REG_W;

  `COR_STATIC_ASSERT(gen_regs_check, NUM_REGS == 32 || NUM_REGS == 64,
                     "cor_decoder: NUM_REGS must be 32 or 64")

  // Split fields
  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  reg_t       rv_rd;
  reg_t       rv_rs1;
  reg_t       rv_rs2;
  reg_t       dsp_rd;
  reg_t       dsp_rs1;
  reg_t       dsp_rs2;

  assign opcode  = instr_i[6:0];
  assign funct3  = instr_i[14:12];
  assign funct7  = instr_i[31:25];
  assign rv_rd   = {1'b0, instr_i[11:7]};
  assign rv_rs1  = {1'b0, instr_i[19:15]};
  assign rv_rs2  = {1'b0, instr_i[24:20]};
  assign dsp_rd  = instr_i[12:7];
  assign dsp_rs1 = instr_i[18:13];
  assign dsp_rs2 = instr_i[24:19];

  // Build immediates
  word_t imm_i_type;
  word_t imm_s_type;
  word_t imm_b_type;
  word_t imm_u_type;
  word_t imm_j_type;
  word_t imm_csr;
  word_t imm_dsp;

  assign imm_i_type = {{20{instr_i[31]}}, instr_i[31:20]};
  assign imm_s_type = {{20{instr_i[31]}}, instr_i[31:25], instr_i[11:7]};
  assign imm_b_type = {
    {19{instr_i[31]}}, instr_i[31], instr_i[7], instr_i[30:25], instr_i[11:8], 1'b0
  };
  assign imm_u_type = {instr_i[31:12], 12'b0};
  assign imm_j_type = {
    {11{instr_i[31]}}, instr_i[31], instr_i[19:12], instr_i[20], instr_i[30:21], 1'b0
  };
  assign imm_csr = word_t'(instr_i[19:15]);
  assign imm_dsp = word_t'(dsp_rs2);

  // Decode by major opcode
  dec_t dec;
  logic illegal;
  logic gpr_range_check;

  always_comb begin
    dec             = '0;
    dec.fu          = FU_NONE;
    dec.op          = OP_NONE;
    illegal         = 1'b0;
    gpr_range_check = 1'b0;

    unique case (opcode)
      OPC_LUI: begin
        dec.fu    = FU_ALU;
        dec.op    = OP_LUI;
        dec.rd    = rv_rd;
        dec.rd_we = 1'b1;
        dec.b_imm = 1'b1;
        dec.imm   = imm_u_type;
      end

      OPC_AUIPC: begin
        dec.fu    = FU_ALU;
        dec.op    = OP_AUIPC;
        dec.rd    = rv_rd;
        dec.rd_we = 1'b1;
        dec.b_imm = 1'b1;
        dec.imm   = imm_u_type;
      end

      OPC_JAL: begin
        dec.fu    = FU_BRANCH;
        dec.op    = OP_JAL;
        dec.rd    = rv_rd;
        dec.rd_we = 1'b1;
        dec.b_imm = 1'b1;
        dec.imm   = imm_j_type;
      end

      OPC_JALR: begin
        dec.fu     = FU_BRANCH;
        dec.op     = OP_JALR;
        dec.rd     = rv_rd;
        dec.rd_we  = 1'b1;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.b_imm  = 1'b1;
        dec.imm    = imm_i_type;
        illegal    = funct3 != 3'b000;
      end

      OPC_BRANCH: begin
        dec.fu     = FU_BRANCH;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.rs2    = rv_rs2;
        dec.rs2_re = 1'b1;
        dec.imm    = imm_b_type;
        unique case (funct3)
          3'b000:  dec.op = OP_BEQ;
          3'b001:  dec.op = OP_BNE;
          3'b100:  dec.op = OP_BLT;
          3'b101:  dec.op = OP_BGE;
          3'b110:  dec.op = OP_BLTU;
          3'b111:  dec.op = OP_BGEU;
          default: illegal = 1'b1;
        endcase
      end

      OPC_LOAD: begin
        dec.fu     = FU_MEM;
        dec.rd     = rv_rd;
        dec.rd_we  = 1'b1;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.b_imm  = 1'b1;
        dec.imm    = imm_i_type;
        unique case (funct3)
          3'b000:  dec.op = OP_LB;
          3'b001:  dec.op = OP_LH;
          3'b010:  dec.op = OP_LW;
          3'b100:  dec.op = OP_LBU;
          3'b101:  dec.op = OP_LHU;
          default: illegal = 1'b1;
        endcase
      end

      OPC_STORE: begin
        dec.fu     = FU_MEM;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.rs2    = rv_rs2;
        dec.rs2_re = 1'b1;
        dec.imm    = imm_s_type;
        unique case (funct3)
          3'b000:  dec.op = OP_SB;
          3'b001:  dec.op = OP_SH;
          3'b010:  dec.op = OP_SW;
          default: illegal = 1'b1;
        endcase
      end

      OPC_OP_IMM: begin
        dec.fu     = FU_ALU;
        dec.rd     = rv_rd;
        dec.rd_we  = 1'b1;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.b_imm  = 1'b1;
        dec.imm    = imm_i_type;
        unique case (funct3)
          3'b000: dec.op = OP_ADD;
          3'b010: dec.op = OP_SLT;
          3'b011: dec.op = OP_SLTU;
          3'b100: dec.op = OP_XOR;
          3'b110: dec.op = OP_OR;
          3'b111: dec.op = OP_AND;
          3'b001: begin
            dec.op  = OP_SLL;
            illegal = funct7 != 7'h00;
          end
          default: begin
            dec.op  = funct7[5] ? OP_SRA : OP_SRL;
            illegal = {funct7[6], funct7[4:0]} != 6'h00;
          end
        endcase
      end

      OPC_OP: begin
        dec.fu     = FU_ALU;
        dec.rd     = rv_rd;
        dec.rd_we  = 1'b1;
        dec.rs1    = rv_rs1;
        dec.rs1_re = 1'b1;
        dec.rs2    = rv_rs2;
        dec.rs2_re = 1'b1;
        unique case (funct7)
          7'h00: begin
            unique case (funct3)
              3'b000:  dec.op = OP_ADD;
              3'b001:  dec.op = OP_SLL;
              3'b010:  dec.op = OP_SLT;
              3'b011:  dec.op = OP_SLTU;
              3'b100:  dec.op = OP_XOR;
              3'b101:  dec.op = OP_SRL;
              3'b110:  dec.op = OP_OR;
              default: dec.op = OP_AND;
            endcase
          end
          7'h20: begin
            unique case (funct3)
              3'b000:  dec.op = OP_SUB;
              3'b101:  dec.op = OP_SRA;
              default: illegal = 1'b1;
            endcase
          end
          7'h01: begin
            dec.fu = funct3[2] ? FU_DIV : FU_MUL;
            unique case (funct3)
              3'b000:  dec.op = OP_MUL;
              3'b001:  dec.op = OP_MULH;
              3'b010:  dec.op = OP_MULHSU;
              3'b011:  dec.op = OP_MULHU;
              3'b100:  dec.op = OP_DIV;
              3'b101:  dec.op = OP_DIVU;
              3'b110:  dec.op = OP_REM;
              default: dec.op = OP_REMU;
            endcase
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_MISC_MEM: begin
        dec.fu = FU_SYS;
        unique case (funct3)
          3'b000:  dec.op = OP_FENCE;
          3'b001:  dec.op = OP_FENCE_I;
          default: illegal = 1'b1;
        endcase
      end

      OPC_SYSTEM: begin
        dec.fu = FU_SYS;
        if (funct3 == 3'b000) begin
          unique case (instr_i)
            32'h0000_0073: dec.op = OP_ECALL;
            32'h0010_0073: dec.op = OP_EBREAK;
            32'h3020_0073: dec.op = OP_MRET;
            32'h1050_0073: dec.op = OP_WFI;
            default:       illegal = 1'b1;
          endcase
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          dec.rd      = rv_rd;
          dec.rd_we   = 1'b1;
          dec.csr     = instr_i[31:20];
          dec.csr_imm = funct3[2];
          if (funct3[2]) begin
            dec.imm = imm_csr;
          end else begin
            dec.rs1    = rv_rs1;
            dec.rs1_re = 1'b1;
          end
          unique case (funct3[1:0])
            2'b01:   dec.op = OP_CSRRW;
            2'b10:   dec.op = OP_CSRRS;
            default: dec.op = OP_CSRRC;
          endcase
        end
      end

      OPC_CUSTOM0: begin
        dec.fu          = FU_DSP;
        dec.rd          = dsp_rd;
        dec.rd_we       = 1'b1;
        dec.rs1         = dsp_rs1;
        dec.rs1_re      = 1'b1;
        dec.rs2         = dsp_rs2;
        dec.rs2_re      = 1'b1;
        gpr_range_check = 1'b1;
        unique case (funct7)
          F7_SADD: dec.op = OP_SADD;
          F7_SSUB: dec.op = OP_SSUB;
          F7_SSLL: dec.op = OP_SSLL;
          F7_MIN:  dec.op = OP_MIN;
          F7_MAX:  dec.op = OP_MAX;
          F7_MINU: dec.op = OP_MINU;
          F7_MAXU: dec.op = OP_MAXU;
          F7_MULQ15: begin
            dec.fu = FU_MUL;
            dec.op = OP_MULQ15;
          end
          F7_MULQ31: begin
            dec.fu = FU_MUL;
            dec.op = OP_MULQ31;
          end
          F7_SNEG, F7_SABS, F7_CLS, F7_MOV: begin
            unique case (funct7)
              F7_SNEG: dec.op = OP_SNEG;
              F7_SABS: dec.op = OP_SABS;
              F7_CLS:  dec.op = OP_CLS;
              default: dec.op = OP_MOV;
            endcase
            dec.rs2    = '0;
            dec.rs2_re = 1'b0;
            illegal    = dsp_rs2 != '0;
          end
          F7_SSLLI, F7_CLIP: begin
            dec.op     = (funct7 == F7_SSLLI) ? OP_SSLL : OP_CLIP;
            dec.rs2    = '0;
            dec.rs2_re = 1'b0;
            dec.b_imm  = 1'b1;
            dec.imm    = imm_dsp;
            illegal    = dsp_rs2[REG_W-1];
          end
          default: illegal = 1'b1;
        endcase
      end

      OPC_CUSTOM1: begin
        dec.fu          = FU_MUL;
        gpr_range_check = 1'b1;
        unique case (funct7)
          F7_MAC, F7_MSU, F7_MACS, F7_MSUS: begin
            unique case (funct7)
              F7_MAC:  dec.op = OP_MAC;
              F7_MSU:  dec.op = OP_MSU;
              F7_MACS: dec.op = OP_MACS;
              default: dec.op = OP_MSUS;
            endcase
            dec.acc    = dsp_rd[ACC_W-1:0];
            dec.acc_re = 1'b1;
            dec.acc_we = 1'b1;
            dec.rs1    = dsp_rs1;
            dec.rs1_re = 1'b1;
            dec.rs2    = dsp_rs2;
            dec.rs2_re = 1'b1;
            illegal    = dsp_rd[REG_W-1:ACC_W] != '0;
          end
          F7_ACCRD: begin
            dec.op     = OP_ACCRD;
            dec.rd     = dsp_rd;
            dec.rd_we  = 1'b1;
            dec.acc    = dsp_rs1[ACC_W-1:0];
            dec.acc_re = 1'b1;
            dec.b_imm  = 1'b1;
            dec.imm    = imm_dsp;
            illegal    = dsp_rs1[REG_W-1:ACC_W] != '0;
          end
          F7_ACCRDL, F7_ACCRDH: begin
            dec.op     = (funct7 == F7_ACCRDL) ? OP_ACCRDL : OP_ACCRDH;
            dec.rd     = dsp_rd;
            dec.rd_we  = 1'b1;
            dec.acc    = dsp_rs1[ACC_W-1:0];
            dec.acc_re = 1'b1;
            illegal    = dsp_rs1[REG_W-1:ACC_W] != '0 || dsp_rs2 != '0;
          end
          F7_ACCWR: begin
            dec.op     = OP_ACCWR;
            dec.acc    = dsp_rd[ACC_W-1:0];
            dec.acc_we = 1'b1;
            dec.rs1    = dsp_rs1;
            dec.rs1_re = 1'b1;
            dec.rs2    = dsp_rs2;
            dec.rs2_re = 1'b1;
            illegal    = dsp_rd[REG_W-1:ACC_W] != '0;
          end
          F7_ACCCLR: begin
            dec.op     = OP_ACCCLR;
            dec.acc    = dsp_rd[ACC_W-1:0];
            dec.acc_we = 1'b1;
            illegal    = dsp_rd[REG_W-1:ACC_W] != '0 || dsp_rs1 != '0 || dsp_rs2 != '0;
          end
          // Carry the loop and the body length to WB in the CSR field
          F7_LPSETUP: begin
            dec.fu     = FU_SYS;
            dec.op     = OP_LPSETUP;
            dec.rs1    = dsp_rs1;
            dec.rs1_re = 1'b1;
            dec.csr    = CSR_W'({dsp_rd[0], dsp_rs2});
            illegal    = dsp_rd[REG_W-1:1] != '0;
          end
          default: illegal = 1'b1;
        endcase
      end

      default: illegal = 1'b1;
    endcase

    // Reject registers the build does not have
    if (gpr_range_check && NUM_REGS < REG_SPACE) begin
      if ((dec.rd_we && dec.rd[REG_W-1]) || (dec.rs1_re && dec.rs1[REG_W-1])
          || (dec.rs2_re && dec.rs2[REG_W-1])) begin
        illegal = 1'b1;
      end
    end

    // Writes to x0 are no writes
    if (dec.rd == '0) begin
      dec.rd_we = 1'b0;
    end

    // Strip an illegal operation down to its flag. LPSETUP keeps its name for the trace.
    if (illegal) begin
      dec         = '0;
      dec.fu      = (opcode == OPC_CUSTOM1 && funct7 == F7_LPSETUP) ? FU_SYS : FU_NONE;
      dec.op      = (opcode == OPC_CUSTOM1 && funct7 == F7_LPSETUP) ? OP_LPSETUP : OP_NONE;
      dec.illegal = 1'b1;
    end
  end

  assign dec_o = dec;

endmodule
