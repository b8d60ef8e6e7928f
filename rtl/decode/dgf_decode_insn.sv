module dgf_decode_insn
  import dgf_pkg::*;
(
    input  logic       [31:0] insn,
    input  logic       [ 1:0] fs,
    input  logic       [ 2:0] frm,
    input  priv_e             priv,
    output op_fields_t        f,
    output areg_t             rs1,
    output logic              rs1_valid,
    output logic              rs1_fp,
    output areg_t             rs2,
    output logic              rs2_valid,
    output logic              rs2_fp,
    output areg_t             rs3,
    output logic              rs3_valid,
    output areg_t             rd,
    output logic              rd_valid,
    output logic              rd_fp,
    output logic              illegal
);

  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpMiscMem = 7'b0001111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpAuipc = 7'b0010111;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpAmo = 7'b0101111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpMadd = 7'b1000011;
  localparam logic [6:0] OpMsub = 7'b1000111;
  localparam logic [6:0] OpNmsub = 7'b1001011;
  localparam logic [6:0] OpNmadd = 7'b1001111;
  localparam logic [6:0] OpFp = 7'b1010011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [6:0] OpSystem = 7'b1110011;
  localparam logic [2:0] RmDynamic = 3'b111;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [6:0] funct7;
  logic [4:0] funct5;
  logic [1:0] fmt;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_u;
  logic [20:0] offset_b;
  logic [20:0] offset_j;
  logic fp_off;
  logic rm_bad;
  logic fmt_bad;

  assign opcode = insn[6:0];
  assign funct3 = insn[14:12];
  assign funct7 = insn[31:25];
  assign funct5 = insn[31:27];
  assign fmt = insn[26:25];
  assign imm_i = {{20{insn[31]}}, insn[31:20]};
  assign imm_s = {{20{insn[31]}}, insn[31:25], insn[11:7]};
  assign imm_u = {insn[31:12], 12'b0};
  assign offset_b = {{9{insn[31]}}, insn[7], insn[30:25], insn[11:8], 1'b0};
  assign offset_j = {insn[31], insn[19:12], insn[20], insn[30:21], 1'b0};

  // fp availability and rounding mode
  assign fp_off = (fs == 2'b00);
  assign rm_bad = (funct3 == 3'b101) || (funct3 == 3'b110) ||
      ((funct3 == RmDynamic) && (frm > 3'b100));
  assign fmt_bad = fmt[1];

  always_comb begin
    f          = '0;
    f.fu       = FU_ALU;
    f.br_cond  = BR_EQ;
    f.fuse     = FUSE_NONE;
    f.mem_size = SIZE_B;
    f.fp_fmt   = fp_fmt_e'({1'b0, fmt[0]});
    f.rm       = funct3;
    rs1        = insn[19:15];
    rs2        = insn[24:20];
    rs3        = insn[31:27];
    rd         = insn[11:7];
    rs1_valid  = 1'b0;
    rs2_valid  = 1'b0;
    rs3_valid  = 1'b0;
    rd_valid   = 1'b0;
    rs1_fp     = 1'b0;
    rs2_fp     = 1'b0;
    rd_fp      = 1'b0;
    illegal    = 1'b0;

    unique case (opcode)
      OpLui: begin
        f.op      = op_t'(ALU_ADD);
        f.imm     = imm_u;
        rs1       = '0;
        rs1_valid = 1'b1;
        rd_valid  = 1'b1;
      end

      OpAuipc: begin
        f.op     = op_t'(ALU_AUIPC);
        f.imm    = imm_u;
        rd_valid = 1'b1;
      end

      OpJal: begin
        f.fu        = FU_BRANCH;
        f.br_cond   = BR_JAL;
        f.br_offset = offset_j;
        rd_valid    = 1'b1;
      end

      OpJalr: begin
        f.fu      = FU_BRANCH;
        f.br_cond = BR_JALR;
        f.imm     = imm_i;
        rs1_valid = 1'b1;
        rd_valid  = 1'b1;
        illegal   = (funct3 != 3'b000);
      end

      OpBranch: begin
        f.fu        = FU_BRANCH;
        f.br_offset = offset_b;
        rs1_valid   = 1'b1;
        rs2_valid   = 1'b1;
        unique case (funct3)
          3'b000:  f.br_cond = BR_EQ;
          3'b001:  f.br_cond = BR_NE;
          3'b100:  f.br_cond = BR_LT;
          3'b101:  f.br_cond = BR_GE;
          3'b110:  f.br_cond = BR_LTU;
          3'b111:  f.br_cond = BR_GEU;
          default: illegal = 1'b1;
        endcase
      end

      OpLoad, OpLoadFp: begin
        f.fu           = FU_LOAD;
        f.imm          = imm_i;
        f.mem_size     = mem_size_e'(funct3[1:0]);
        f.mem_unsigned = funct3[2];
        rs1_valid      = 1'b1;
        rd_valid       = 1'b1;
        if (opcode == OpLoadFp) begin
          rd_fp    = 1'b1;
          f.fp_fmt = funct3[0] ? FMT_D : FMT_S;
          illegal = fp_off || !((funct3 == 3'b010) || (funct3 == 3'b011));
        end else begin
          illegal = (funct3 == 3'b111);
        end
      end

      OpStore, OpStoreFp: begin
        f.fu       = FU_STORE;
        f.imm      = imm_s;
        f.mem_size = mem_size_e'(funct3[1:0]);
        rs1_valid  = 1'b1;
        rs2_valid  = 1'b1;
        if (opcode == OpStoreFp) begin
          rs2_fp   = 1'b1;
          f.fp_fmt = funct3[0] ? FMT_D : FMT_S;
          illegal  = fp_off || !((funct3 == 3'b010) || (funct3 == 3'b011));
        end else begin
          illegal = funct3[2];
        end
      end

      OpMiscMem: begin
        f.fu        = FU_SYSTEM;
        f.serialize = 1'b1;
        if (funct3 == 3'b000) begin
          f.op = (insn[31:20] == 12'h833) ? op_t'(SYS_FENCE_TSO) : op_t'(SYS_FENCE);
        end else if (funct3 == 3'b001) begin
          f.op = op_t'(SYS_FENCE_I);
        end else begin
          illegal = 1'b1;
        end
      end

      OpImm: begin
        f.imm     = imm_i;
        rs1_valid = 1'b1;
        rd_valid  = 1'b1;
        unique case (funct3)
          3'b000: f.op = op_t'(ALU_ADD);
          3'b010: f.op = op_t'(ALU_SLT);
          3'b011: f.op = op_t'(ALU_SLTU);
          3'b100: f.op = op_t'(ALU_XOR);
          3'b110: f.op = op_t'(ALU_OR);
          3'b111: f.op = op_t'(ALU_AND);
          3'b001: begin
            f.imm = {26'b0, insn[25:20]};
            if (insn[31:26] == 6'b000000) begin
              f.op = op_t'(ALU_SLL);
            end else if (insn[31:20] == 12'h600) begin
              f.op = op_t'(ALU_CLZ);
            end else if (insn[31:20] == 12'h601) begin
              f.op = op_t'(ALU_CTZ);
            end else if (insn[31:20] == 12'h602) begin
              f.op = op_t'(ALU_CPOP);
            end else if (insn[31:20] == 12'h604) begin
              f.op = op_t'(ALU_SEXTB);
            end else if (insn[31:20] == 12'h605) begin
              f.op = op_t'(ALU_SEXTH);
            end else begin
              illegal = 1'b1;
            end
          end
          default: begin
            f.imm = {26'b0, insn[25:20]};
            if (insn[31:26] == 6'b000000) begin
              f.op = op_t'(ALU_SRL);
            end else if (insn[31:26] == 6'b010000) begin
              f.op = op_t'(ALU_SRA);
            end else if (insn[31:26] == 6'b011000) begin
              f.op = op_t'(ALU_ROR);
            end else if (insn[31:20] == 12'h287) begin
              f.op = op_t'(ALU_ORCB);
            end else if (insn[31:20] == 12'h6B8) begin
              f.op = op_t'(ALU_REV8);
            end else begin
              illegal = 1'b1;
            end
          end
        endcase
      end

      OpImm32: begin
        f.imm     = imm_i;
        rs1_valid = 1'b1;
        rd_valid  = 1'b1;
        unique case (funct3)
          3'b000:  f.op = op_t'(ALU_ADDW);
          3'b001: begin
            f.imm = {26'b0, insn[25:20]};
            if (funct7 == 7'b0000000) begin
              f.op = op_t'(ALU_SLLW);
            end else if (insn[31:26] == 6'b000010) begin
              f.op = op_t'(ALU_SLLIUW);
            end else if (insn[31:20] == 12'h600) begin
              f.op = op_t'(ALU_CLZW);
            end else if (insn[31:20] == 12'h601) begin
              f.op = op_t'(ALU_CTZW);
            end else if (insn[31:20] == 12'h602) begin
              f.op = op_t'(ALU_CPOPW);
            end else begin
              illegal = 1'b1;
            end
          end
          3'b101: begin
            f.imm = {26'b0, insn[25:20]};
            if (funct7 == 7'b0000000) begin
              f.op = op_t'(ALU_SRLW);
            end else if (funct7 == 7'b0100000) begin
              f.op = op_t'(ALU_SRAW);
            end else if (funct7 == 7'b0110000) begin
              f.op = op_t'(ALU_RORW);
            end else begin
              illegal = 1'b1;
            end
          end
          default: illegal = 1'b1;
        endcase
      end

      OpReg: begin
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rd_valid  = 1'b1;
        unique case ({
          funct7, funct3
        })
          10'b0000000_000: f.op = op_t'(ALU_ADD);
          10'b0000000_001: f.op = op_t'(ALU_SLL);
          10'b0000000_010: f.op = op_t'(ALU_SLT);
          10'b0000000_011: f.op = op_t'(ALU_SLTU);
          10'b0000000_100: f.op = op_t'(ALU_XOR);
          10'b0000000_101: f.op = op_t'(ALU_SRL);
          10'b0000000_110: f.op = op_t'(ALU_OR);
          10'b0000000_111: f.op = op_t'(ALU_AND);
          10'b0100000_000: f.op = op_t'(ALU_SUB);
          10'b0100000_101: f.op = op_t'(ALU_SRA);
          10'b0100000_100: f.op = op_t'(ALU_XNOR);
          10'b0100000_110: f.op = op_t'(ALU_ORN);
          10'b0100000_111: f.op = op_t'(ALU_ANDN);
          10'b0010000_010: f.op = op_t'(ALU_SH1ADD);
          10'b0010000_100: f.op = op_t'(ALU_SH2ADD);
          10'b0010000_110: f.op = op_t'(ALU_SH3ADD);
          10'b0000101_100: f.op = op_t'(ALU_MIN);
          10'b0000101_101: f.op = op_t'(ALU_MINU);
          10'b0000101_110: f.op = op_t'(ALU_MAX);
          10'b0000101_111: f.op = op_t'(ALU_MAXU);
          10'b0110000_001: f.op = op_t'(ALU_ROL);
          10'b0110000_101: f.op = op_t'(ALU_ROR);
          10'b0000001_000: begin
            f.fu = FU_MUL;
            f.op = op_t'(MD_MUL);
          end
          10'b0000001_001: begin
            f.fu = FU_MUL;
            f.op = op_t'(MD_MULH);
          end
          10'b0000001_010: begin
            f.fu = FU_MUL;
            f.op = op_t'(MD_MULHSU);
          end
          10'b0000001_011: begin
            f.fu = FU_MUL;
            f.op = op_t'(MD_MULHU);
          end
          10'b0000001_100: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_DIV);
          end
          10'b0000001_101: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_DIVU);
          end
          10'b0000001_110: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_REM);
          end
          10'b0000001_111: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_REMU);
          end
          default: illegal = 1'b1;
        endcase
      end

      OpReg32: begin
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rd_valid  = 1'b1;
        unique case ({
          funct7, funct3
        })
          10'b0000000_000: f.op = op_t'(ALU_ADDW);
          10'b0000000_001: f.op = op_t'(ALU_SLLW);
          10'b0000000_101: f.op = op_t'(ALU_SRLW);
          10'b0100000_000: f.op = op_t'(ALU_SUBW);
          10'b0100000_101: f.op = op_t'(ALU_SRAW);
          10'b0000100_000: f.op = op_t'(ALU_ADDUW);
          10'b0010000_010: f.op = op_t'(ALU_SH1ADDUW);
          10'b0010000_100: f.op = op_t'(ALU_SH2ADDUW);
          10'b0010000_110: f.op = op_t'(ALU_SH3ADDUW);
          10'b0110000_001: f.op = op_t'(ALU_ROLW);
          10'b0110000_101: f.op = op_t'(ALU_RORW);
          10'b0000100_100: begin
            f.op      = op_t'(ALU_ZEXTH);
            rs2_valid = 1'b0;
            illegal   = (rs2 != '0);
          end
          10'b0000001_000: begin
            f.fu = FU_MUL;
            f.op = op_t'(MD_MULW);
          end
          10'b0000001_100: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_DIVW);
          end
          10'b0000001_101: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_DIVUW);
          end
          10'b0000001_110: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_REMW);
          end
          10'b0000001_111: begin
            f.fu = FU_DIV;
            f.op = op_t'(MD_REMUW);
          end
          default:         illegal = 1'b1;
        endcase
      end

      OpAmo: begin
        f.fu        = FU_AMO;
        f.mem_size  = mem_size_e'(funct3[1:0]);
        f.imm       = {30'b0, insn[26:25]};
        f.serialize = 1'b1;
        rs1_valid   = 1'b1;
        rs2_valid   = 1'b1;
        rd_valid    = 1'b1;
        illegal     = !((funct3 == 3'b010) || (funct3 == 3'b011));
        unique case (funct5)
          5'b00010: begin
            f.op      = op_t'(AMO_LR);
            rs2_valid = 1'b0;
            illegal   = illegal || (insn[24:20] != '0);
          end
          5'b00011: f.op = op_t'(AMO_SC);
          5'b00001: f.op = op_t'(AMO_SWAP);
          5'b00000: f.op = op_t'(AMO_ADD);
          5'b00100: f.op = op_t'(AMO_XOR);
          5'b01100: f.op = op_t'(AMO_AND);
          5'b01000: f.op = op_t'(AMO_OR);
          5'b10000: f.op = op_t'(AMO_MIN);
          5'b10100: f.op = op_t'(AMO_MAX);
          5'b11000: f.op = op_t'(AMO_MINU);
          5'b11100: f.op = op_t'(AMO_MAXU);
          default:  illegal = 1'b1;
        endcase
      end

      OpMadd, OpMsub, OpNmsub, OpNmadd: begin
        f.fu      = FU_FMA;
        rs1_valid = 1'b1;
        rs2_valid = 1'b1;
        rs3_valid = 1'b1;
        rs1_fp    = 1'b1;
        rs2_fp    = 1'b1;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        illegal   = fp_off || rm_bad || fmt_bad;
        unique case (opcode)
          OpMadd:  f.op = op_t'(FP_MADD);
          OpMsub:  f.op = op_t'(FP_MSUB);
          OpNmsub: f.op = op_t'(FP_NMSUB);
          default: f.op = op_t'(FP_NMADD);
        endcase
      end

      OpFp: begin
        rs1_valid = 1'b1;
        rs1_fp    = 1'b1;
        rd_valid  = 1'b1;
        rd_fp     = 1'b1;
        unique case (funct5)
          5'b00000, 5'b00001: begin
            f.fu      = FU_FADD;
            f.op      = funct5[0] ? op_t'(FP_SUB) : op_t'(FP_ADD);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            illegal   = rm_bad;
          end
          5'b00010: begin
            f.fu      = FU_FMA;
            f.op      = op_t'(FP_MUL);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            illegal   = rm_bad;
          end
          5'b00011: begin
            f.fu      = FU_FDIV;
            f.op      = op_t'(FP_DIV);
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            illegal   = rm_bad;
          end
          5'b01011: begin
            f.fu    = FU_FDIV;
            f.op    = op_t'(FP_SQRT);
            illegal = rm_bad || (rs2 != '0);
          end
          5'b00100: begin
            f.fu      = FU_FMISC;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            unique case (funct3)
              3'b000:  f.op = op_t'(FP_SGNJ);
              3'b001:  f.op = op_t'(FP_SGNJN);
              3'b010:  f.op = op_t'(FP_SGNJX);
              default: illegal = 1'b1;
            endcase
          end
          5'b00101: begin
            f.fu      = FU_FMISC;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            unique case (funct3)
              3'b000:  f.op = op_t'(FP_MIN);
              3'b001:  f.op = op_t'(FP_MAX);
              default: illegal = 1'b1;
            endcase
          end
          5'b10100: begin
            f.fu      = FU_FMISC;
            rs2_valid = 1'b1;
            rs2_fp    = 1'b1;
            rd_fp     = 1'b0;
            unique case (funct3)
              3'b010:  f.op = op_t'(FP_EQ);
              3'b001:  f.op = op_t'(FP_LT);
              3'b000:  f.op = op_t'(FP_LE);
              default: illegal = 1'b1;
            endcase
          end
          5'b01000: begin
            f.fu     = FU_FCVT;
            f.op     = op_t'(FP_CVT_F_F);
            f.imm[2] = rs2[0];
            illegal  = rm_bad || (rs2[4:1] != '0) || (rs2[0] == fmt[0]);
          end
          5'b11000: begin
            f.fu       = FU_FCVT;
            f.op       = op_t'(FP_CVT_I_F);
            f.imm[1:0] = rs2[1:0];
            f.imm[2]   = fmt[0];
            rd_fp      = 1'b0;
            illegal    = rm_bad || (rs2[4:2] != '0);
          end
          5'b11010: begin
            f.fu       = FU_I2F;
            f.op       = op_t'(FP_CVT_F_I);
            f.imm[1:0] = rs2[1:0];
            rs1_fp     = 1'b0;
            illegal    = rm_bad || (rs2[4:2] != '0);
          end
          5'b11100: begin
            f.fu  = FU_FMISC;
            rd_fp = 1'b0;
            if ((rs2 == '0) && (funct3 == 3'b000)) begin
              f.op = op_t'(FP_MV_X_F);
            end else if ((rs2 == '0) && (funct3 == 3'b001)) begin
              f.op = op_t'(FP_CLASS);
            end else begin
              illegal = 1'b1;
            end
          end
          5'b11110: begin
            f.fu    = FU_I2F;
            f.op    = op_t'(FP_MV_F_X);
            rs1_fp  = 1'b0;
            illegal = (rs2 != '0) || (funct3 != 3'b000);
          end
          default: illegal = 1'b1;
        endcase
        if (fp_off || fmt_bad) begin
          illegal = 1'b1;
        end
      end

      OpSystem: begin
        f.serialize = 1'b1;
        if (funct3 == 3'b000) begin
          f.fu = FU_SYSTEM;
          if (insn == 32'h0000_0073) begin
            f.op = op_t'(SYS_ECALL);
          end else if (insn == 32'h0010_0073) begin
            f.op = op_t'(SYS_EBREAK);
          end else if (insn == 32'h3020_0073) begin
            f.op    = op_t'(SYS_MRET);
            illegal = (priv != PRIV_M);
          end else if (insn == 32'h1020_0073) begin
            f.op    = op_t'(SYS_SRET);
            illegal = (priv == PRIV_U);
          end else if (insn == 32'h1050_0073) begin
            f.op = op_t'(SYS_WFI);
          end else if ((funct7 == 7'b0001001) && (rd == '0)) begin
            f.op      = op_t'(SYS_SFENCE_VMA);
            rs1_valid = 1'b1;
            rs2_valid = 1'b1;
            illegal   = (priv == PRIV_U);
          end else begin
            illegal = 1'b1;
          end
        end else if (funct3 == 3'b100) begin
          illegal = 1'b1;
        end else begin
          f.fu       = FU_CSR;
          f.op       = op_t'(csr_op_e'(funct3[1:0] - 2'd1));
          f.csr_addr = insn[31:20];
          f.imm[4:0] = insn[19:15];
          f.imm[5]   = funct3[2];
          rs1_valid  = !funct3[2];
          rd_valid   = 1'b1;
        end
      end

      default: illegal = 1'b1;
    endcase

    // x0 is never a destination; fp registers always are
    if (!rd_fp && (rd == '0)) begin
      rd_valid = 1'b0;
    end

    // control state of a rejected encoding must not leak into the rob
    if (illegal) begin
      f.fu        = FU_NONE;
      f.serialize = 1'b0;
      rs1_valid   = 1'b0;
      rs2_valid   = 1'b0;
      rs3_valid   = 1'b0;
      rd_valid    = 1'b0;
    end
  end

endmodule
