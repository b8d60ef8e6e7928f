// reference decoder for the decode testbench, written from the instruction set tables
package tb_decode_ref;
  import dgf_pkg::*;

  typedef struct {
    bit        legal;
    fu_e       fu;
    int        op;
    bit        check_op;
    br_cond_e  br_cond;
    bit [31:0] imm;
    bit        check_imm;
    bit [20:0] br_offset;
    mem_size_e mem_size;
    bit        mem_unsigned;
    bit        check_mem;
    fp_fmt_e   fp_fmt;
    bit        check_fmt;
    bit [2:0]  rm;
    bit        check_rm;
    bit [11:0] csr_addr;
    bit        serialize;
    bit [4:0]  rs1;
    bit        rs1_valid;
    bit        rs1_fp;
    bit [4:0]  rs2;
    bit        rs2_valid;
    bit        rs2_fp;
    bit [4:0]  rs3;
    bit        rs3_valid;
    bit [4:0]  rd;
    bit        rd_valid;
    bit        rd_fp;
    bit        control;
    bit        cond_branch;
    bit        jal;
    bit        jalr;
  } ref_op_t;

  function automatic bit [31:0] sx(bit [31:0] value, int bits);
    bit [31:0] mask;
    mask  = (32'h1 << bits) - 1;
    value = value & mask;
    if (value[bits-1]) value = value | ~mask;
    return value;
  endfunction

  // rvc to 32-bit, from the quadrant tables; returns 0 for reserved encodings
  function automatic bit [31:0] expand(bit [15:0] c, output bit ok);
    bit [4:0] rd, rs2, rdp, rs1p, rs2p;
    bit [31:0] imm;
    bit [ 2:0] f3;
    ok   = 1;
    rd   = c[11:7];
    rs2  = c[6:2];
    rdp  = 8 + c[4:2];
    rs1p = 8 + c[9:7];
    rs2p = 8 + c[4:2];
    f3   = c[15:13];
    case (c[1:0])
      2'd0:
      case (f3)
        0: begin
          imm = {c[10:7], c[12:11], c[5], c[6], 2'b0};
          if (imm == 0) ok = 0;
          return {imm[11:0], 5'd2, 3'd0, rdp, 7'h13};
        end
        1: begin
          imm = {c[6:5], c[12:10], 3'b0};
          return {imm[11:0], rs1p, 3'd3, rdp, 7'h07};
        end
        2: begin
          imm = {c[5], c[12:10], c[6], 2'b0};
          return {imm[11:0], rs1p, 3'd2, rdp, 7'h03};
        end
        3: begin
          imm = {c[6:5], c[12:10], 3'b0};
          return {imm[11:0], rs1p, 3'd3, rdp, 7'h03};
        end
        5: begin
          imm = {c[6:5], c[12:10], 3'b0};
          return {imm[11:5], rs2p, rs1p, 3'd3, imm[4:0], 7'h27};
        end
        6: begin
          imm = {c[5], c[12:10], c[6], 2'b0};
          return {imm[11:5], rs2p, rs1p, 3'd2, imm[4:0], 7'h23};
        end
        7: begin
          imm = {c[6:5], c[12:10], 3'b0};
          return {imm[11:5], rs2p, rs1p, 3'd3, imm[4:0], 7'h23};
        end
        default: begin
          ok = 0;
          return 0;
        end
      endcase
      2'd1: begin
        imm = sx({c[12], c[6:2]}, 6);
        case (f3)
          0: return {imm[11:0], rd, 3'd0, rd, 7'h13};
          1: begin
            if (rd == 0) ok = 0;
            return {imm[11:0], rd, 3'd0, rd, 7'h1b};
          end
          2: return {imm[11:0], 5'd0, 3'd0, rd, 7'h13};
          3:
          if (rd == 2) begin
            imm = sx({c[12], c[4:3], c[5], c[2], c[6], 4'b0}, 10);
            if (imm == 0) ok = 0;
            return {imm[11:0], 5'd2, 3'd0, 5'd2, 7'h13};
          end else begin
            imm = sx({c[12], c[6:2]}, 6);
            if (imm == 0) ok = 0;
            return {imm[19:0], rd, 7'h37};
          end
          4: begin
            case (c[11:10])
              0: return {6'd0, c[12], c[6:2], rs1p, 3'd5, rs1p, 7'h13};
              1: return {6'h10, c[12], c[6:2], rs1p, 3'd5, rs1p, 7'h13};
              2: return {imm[11:0], rs1p, 3'd7, rs1p, 7'h13};
              default:
              case ({
                c[12], c[6:5]
              })
                0: return {7'h20, rs2p, rs1p, 3'd0, rs1p, 7'h33};
                1: return {7'h00, rs2p, rs1p, 3'd4, rs1p, 7'h33};
                2: return {7'h00, rs2p, rs1p, 3'd6, rs1p, 7'h33};
                3: return {7'h00, rs2p, rs1p, 3'd7, rs1p, 7'h33};
                4: return {7'h20, rs2p, rs1p, 3'd0, rs1p, 7'h3b};
                5: return {7'h00, rs2p, rs1p, 3'd0, rs1p, 7'h3b};
                default: begin
                  ok = 0;
                  return 0;
                end
              endcase
            endcase
          end
          5: begin
            imm = sx({c[12], c[8], c[10:9], c[6], c[7], c[2], c[11], c[5:3], 1'b0}, 12);
            return {imm[20], imm[10:1], imm[11], imm[19:12], 5'd0, 7'h6f};
          end
          default: begin
            imm = sx({c[12], c[6:5], c[2], c[11:10], c[4:3], 1'b0}, 9);
            return {imm[12], imm[10:5], 5'd0, rs1p, 2'b00, f3[0], imm[4:1], imm[11], 7'h63};
          end
        endcase
      end
      2'd2:
      case (f3)
        0: return {6'd0, c[12], c[6:2], rd, 3'd1, rd, 7'h13};
        1: begin
          imm = {c[4:2], c[12], c[6:5], 3'b0};
          return {imm[11:0], 5'd2, 3'd3, rd, 7'h07};
        end
        2: begin
          if (rd == 0) ok = 0;
          imm = {c[3:2], c[12], c[6:4], 2'b0};
          return {imm[11:0], 5'd2, 3'd2, rd, 7'h03};
        end
        3: begin
          if (rd == 0) ok = 0;
          imm = {c[4:2], c[12], c[6:5], 3'b0};
          return {imm[11:0], 5'd2, 3'd3, rd, 7'h03};
        end
        4: begin
          if (c[12] == 0) begin
            if (rs2 == 0) begin
              if (rd == 0) ok = 0;
              return {12'd0, rd, 3'd0, 5'd0, 7'h67};
            end
            return {7'd0, rs2, 5'd0, 3'd0, rd, 7'h33};
          end
          if (rs2 == 0 && rd == 0) return 32'h00100073;
          if (rs2 == 0) return {12'd0, rd, 3'd0, 5'd1, 7'h67};
          return {7'd0, rs2, rd, 3'd0, rd, 7'h33};
        end
        5: begin
          imm = {c[9:7], c[12:10], 3'b0};
          return {imm[11:5], rs2, 5'd2, 3'd3, imm[4:0], 7'h27};
        end
        6: begin
          imm = {c[8:7], c[12:9], 2'b0};
          return {imm[11:5], rs2, 5'd2, 3'd2, imm[4:0], 7'h23};
        end
        default: begin
          imm = {c[9:7], c[12:10], 3'b0};
          return {imm[11:5], rs2, 5'd2, 3'd3, imm[4:0], 7'h23};
        end
      endcase
      default: begin
        ok = 0;
        return 0;
      end
    endcase
  endfunction

  // 32-bit decode from mask and match pairs
  function automatic ref_op_t decode(bit [31:0] x, bit [1:0] fs, bit [2:0] frm, priv_e priv);
    ref_op_t r;
    bit [6:0] opc;
    bit [2:0] f3;
    bit [6:0] f7;
    bit [11:0] i12;
    bit fp_ok;
    bit rm_ok;
    r           = '{fu: FU_ALU, br_cond: BR_EQ, mem_size: SIZE_B, fp_fmt: FMT_S, default: 0};
    r.legal     = 1;
    r.fu        = FU_ALU;
    r.rs1       = x[19:15];
    r.rs2       = x[24:20];
    r.rs3       = x[31:27];
    r.rd        = x[11:7];
    r.rm        = x[14:12];
    opc         = x[6:0];
    f3          = x[14:12];
    f7          = x[31:25];
    i12         = x[31:20];
    fp_ok       = (fs != 0);
    rm_ok       = (x[14:12] <= 4) || (x[14:12] == 7 && frm <= 4);
    r.imm       = sx(i12, 12);
    r.check_imm = 1;
    r.check_op  = 1;

    if (x[1:0] != 2'b11) begin
      r.legal = 0;
      return r;
    end

    case (opc)
      7'h37: begin
        r.op = ALU_ADD;
        r.imm = {x[31:12], 12'b0};
        r.rs1 = 0;
        r.rs1_valid = 1;
        r.rd_valid = 1;
      end
      7'h17: begin
        r.op = ALU_AUIPC;
        r.imm = {x[31:12], 12'b0};
        r.rd_valid = 1;
      end
      7'h6f: begin
        r.fu = FU_BRANCH;
        r.br_cond = BR_JAL;
        r.check_op = 0;
        r.check_imm = 0;
        r.br_offset = {x[31], x[19:12], x[20], x[30:21], 1'b0};
        r.rd_valid = 1;
        r.control = 1;
        r.jal = 1;
      end
      7'h67: begin
        r.legal = (f3 == 0);
        r.fu = FU_BRANCH;
        r.br_cond = BR_JALR;
        r.check_op = 0;
        r.rs1_valid = 1;
        r.rd_valid = 1;
        r.control = 1;
        r.jalr = 1;
      end
      7'h63: begin
        br_cond_e conds[8] = '{BR_EQ, BR_NE, BR_EQ, BR_EQ, BR_LT, BR_GE, BR_LTU, BR_GEU};
        r.legal = (f3 != 2 && f3 != 3);
        r.fu = FU_BRANCH;
        r.br_cond = conds[f3];
        r.check_op = 0;
        r.check_imm = 0;
        r.br_offset = 21'(sx({x[31], x[7], x[30:25], x[11:8], 1'b0}, 13));
        r.rs1_valid = 1;
        r.rs2_valid = 1;
        r.control = 1;
        r.cond_branch = 1;
      end
      7'h03, 7'h07: begin
        r.fu = FU_LOAD;
        r.check_op = 0;
        r.check_mem = 1;
        r.mem_size = mem_size_e'(f3[1:0]);
        r.mem_unsigned = f3[2];
        r.rs1_valid = 1;
        r.rd_valid = 1;
        if (opc == 7'h07) begin
          r.legal = fp_ok && (f3 == 2 || f3 == 3);
          r.rd_fp = 1;
        end else begin
          r.legal = (f3 != 7);
        end
      end
      7'h23, 7'h27: begin
        r.fu = FU_STORE;
        r.check_op = 0;
        r.check_mem = 1;
        r.mem_size = mem_size_e'(f3[1:0]);
        r.imm = sx({x[31:25], x[11:7]}, 12);
        r.rs1_valid = 1;
        r.rs2_valid = 1;
        if (opc == 7'h27) begin
          r.legal  = fp_ok && (f3 == 2 || f3 == 3);
          r.rs2_fp = 1;
        end else begin
          r.legal = (f3 <= 3);
        end
      end
      7'h0f: begin
        r.fu = FU_SYSTEM;
        r.serialize = 1;
        r.check_imm = 0;
        if (f3 == 0) r.op = (x[31:20] == 12'h833) ? SYS_FENCE_TSO : SYS_FENCE;
        else if (f3 == 1) r.op = SYS_FENCE_I;
        else r.legal = 0;
      end
      7'h13, 7'h1b: begin
        bit w;
        w = (opc == 7'h1b);
        r.rs1_valid = 1;
        r.rd_valid = 1;
        if (f3 == 1 || f3 == 5) r.imm = x[25:20];
        casez ({
          w, f3, x[31:20]
        })
          {1'b0, 3'd0, 12'b????????????} : r.op = ALU_ADD;
          {1'b0, 3'd2, 12'b????????????} : r.op = ALU_SLT;
          {1'b0, 3'd3, 12'b????????????} : r.op = ALU_SLTU;
          {1'b0, 3'd4, 12'b????????????} : r.op = ALU_XOR;
          {1'b0, 3'd6, 12'b????????????} : r.op = ALU_OR;
          {1'b0, 3'd7, 12'b????????????} : r.op = ALU_AND;
          {1'b0, 3'd1, 12'b000000??????} : r.op = ALU_SLL;
          {1'b0, 3'd5, 12'b000000??????} : r.op = ALU_SRL;
          {1'b0, 3'd5, 12'b010000??????} : r.op = ALU_SRA;
          {1'b0, 3'd5, 12'b011000??????} : r.op = ALU_ROR;
          {1'b0, 3'd1, 12'h600} : r.op = ALU_CLZ;
          {1'b0, 3'd1, 12'h601} : r.op = ALU_CTZ;
          {1'b0, 3'd1, 12'h602} : r.op = ALU_CPOP;
          {1'b0, 3'd1, 12'h604} : r.op = ALU_SEXTB;
          {1'b0, 3'd1, 12'h605} : r.op = ALU_SEXTH;
          {1'b0, 3'd5, 12'h287} : r.op = ALU_ORCB;
          {1'b0, 3'd5, 12'h6b8} : r.op = ALU_REV8;
          {1'b1, 3'd0, 12'b????????????} : r.op = ALU_ADDW;
          {1'b1, 3'd1, 12'b0000000?????} : r.op = ALU_SLLW;
          {1'b1, 3'd1, 12'b000010??????} : r.op = ALU_SLLIUW;
          {1'b1, 3'd1, 12'h600} : r.op = ALU_CLZW;
          {1'b1, 3'd1, 12'h601} : r.op = ALU_CTZW;
          {1'b1, 3'd1, 12'h602} : r.op = ALU_CPOPW;
          {1'b1, 3'd5, 12'b0000000?????} : r.op = ALU_SRLW;
          {1'b1, 3'd5, 12'b0100000?????} : r.op = ALU_SRAW;
          {1'b1, 3'd5, 12'b0110000?????} : r.op = ALU_RORW;
          default: r.legal = 0;
        endcase
      end
      7'h33, 7'h3b: begin
        bit w;
        w = (opc == 7'h3b);
        r.rs1_valid = 1;
        r.rs2_valid = 1;
        r.rd_valid = 1;
        r.check_imm = 0;
        case ({
          w, f7, f3
        })
          {1'b0, 7'h00, 3'd0} : r.op = ALU_ADD;
          {1'b0, 7'h00, 3'd1} : r.op = ALU_SLL;
          {1'b0, 7'h00, 3'd2} : r.op = ALU_SLT;
          {1'b0, 7'h00, 3'd3} : r.op = ALU_SLTU;
          {1'b0, 7'h00, 3'd4} : r.op = ALU_XOR;
          {1'b0, 7'h00, 3'd5} : r.op = ALU_SRL;
          {1'b0, 7'h00, 3'd6} : r.op = ALU_OR;
          {1'b0, 7'h00, 3'd7} : r.op = ALU_AND;
          {1'b0, 7'h20, 3'd0} : r.op = ALU_SUB;
          {1'b0, 7'h20, 3'd5} : r.op = ALU_SRA;
          {1'b0, 7'h20, 3'd4} : r.op = ALU_XNOR;
          {1'b0, 7'h20, 3'd6} : r.op = ALU_ORN;
          {1'b0, 7'h20, 3'd7} : r.op = ALU_ANDN;
          {1'b0, 7'h10, 3'd2} : r.op = ALU_SH1ADD;
          {1'b0, 7'h10, 3'd4} : r.op = ALU_SH2ADD;
          {1'b0, 7'h10, 3'd6} : r.op = ALU_SH3ADD;
          {1'b0, 7'h05, 3'd4} : r.op = ALU_MIN;
          {1'b0, 7'h05, 3'd5} : r.op = ALU_MINU;
          {1'b0, 7'h05, 3'd6} : r.op = ALU_MAX;
          {1'b0, 7'h05, 3'd7} : r.op = ALU_MAXU;
          {1'b0, 7'h30, 3'd1} : r.op = ALU_ROL;
          {1'b0, 7'h30, 3'd5} : r.op = ALU_ROR;
          {1'b1, 7'h00, 3'd0} : r.op = ALU_ADDW;
          {1'b1, 7'h00, 3'd1} : r.op = ALU_SLLW;
          {1'b1, 7'h00, 3'd5} : r.op = ALU_SRLW;
          {1'b1, 7'h20, 3'd0} : r.op = ALU_SUBW;
          {1'b1, 7'h20, 3'd5} : r.op = ALU_SRAW;
          {1'b1, 7'h04, 3'd0} : r.op = ALU_ADDUW;
          {1'b1, 7'h10, 3'd2} : r.op = ALU_SH1ADDUW;
          {1'b1, 7'h10, 3'd4} : r.op = ALU_SH2ADDUW;
          {1'b1, 7'h10, 3'd6} : r.op = ALU_SH3ADDUW;
          {1'b1, 7'h30, 3'd1} : r.op = ALU_ROLW;
          {1'b1, 7'h30, 3'd5} : r.op = ALU_RORW;
          {
            1'b1, 7'h04, 3'd4
          } : begin
            r.op = ALU_ZEXTH;
            r.rs2_valid = 0;
            r.legal = (x[24:20] == 0);
          end
          default: begin
            if (f7 == 7'h01) begin
              md_op_e md[16] = '{
                  MD_MUL,
                  MD_MULH,
                  MD_MULHSU,
                  MD_MULHU,
                  MD_DIV,
                  MD_DIVU,
                  MD_REM,
                  MD_REMU,
                  MD_MULW,
                  MD_MUL,
                  MD_MUL,
                  MD_MUL,
                  MD_DIVW,
                  MD_DIVUW,
                  MD_REMW,
                  MD_REMUW
              };
              r.op = md[{w, f3}];
              r.fu = (f3 >= 4) ? FU_DIV : FU_MUL;
              if (w && f3 >= 1 && f3 <= 3) r.legal = 0;
            end else begin
              r.legal = 0;
            end
          end
        endcase
      end
      7'h2f: begin
        bit [4:0] f5;
        f5 = x[31:27];
        r.fu = FU_AMO;
        r.serialize = 1;
        r.check_mem = 1;
        r.mem_size = mem_size_e'(f3[1:0]);
        r.imm = x[26:25];
        r.rs1_valid = 1;
        r.rs2_valid = 1;
        r.rd_valid = 1;
        r.legal = (f3 == 2 || f3 == 3);
        case (f5)
          5'h02: begin
            r.op = AMO_LR;
            r.rs2_valid = 0;
            r.legal = r.legal && (x[24:20] == 0);
          end
          5'h03:   r.op = AMO_SC;
          5'h01:   r.op = AMO_SWAP;
          5'h00:   r.op = AMO_ADD;
          5'h04:   r.op = AMO_XOR;
          5'h0c:   r.op = AMO_AND;
          5'h08:   r.op = AMO_OR;
          5'h10:   r.op = AMO_MIN;
          5'h14:   r.op = AMO_MAX;
          5'h18:   r.op = AMO_MINU;
          5'h1c:   r.op = AMO_MAXU;
          default: r.legal = 0;
        endcase
      end
      7'h43, 7'h47, 7'h4b, 7'h4f: begin
        r.fu = FU_FMA;
        r.op = FP_MADD + ((opc >> 2) & 3);
        r.check_imm = 0;
        r.check_fmt = 1;
        r.fp_fmt = fp_fmt_e'(x[25]);
        r.check_rm = 1;
        r.rs1_valid = 1;
        r.rs2_valid = 1;
        r.rs3_valid = 1;
        r.rs1_fp = 1;
        r.rs2_fp = 1;
        r.rd_valid = 1;
        r.rd_fp = 1;
        r.legal = fp_ok && rm_ok && !x[26];
      end
      7'h53: begin
        bit [4:0] f5;
        f5 = x[31:27];
        r.check_imm = 0;
        r.check_fmt = 1;
        r.fp_fmt = fp_fmt_e'(x[25]);
        r.rs1_valid = 1;
        r.rs1_fp = 1;
        r.rd_valid = 1;
        r.rd_fp = 1;
        r.legal = fp_ok && !x[26];
        case (f5)
          5'h00, 5'h01, 5'h02, 5'h03: begin
            fp_op_e ops[4] = '{FP_ADD, FP_SUB, FP_MUL, FP_DIV};
            fu_e fus[4] = '{FU_FADD, FU_FADD, FU_FMA, FU_FDIV};
            r.op = ops[f5];
            r.fu = fus[f5];
            r.rs2_valid = 1;
            r.rs2_fp = 1;
            r.check_rm = 1;
            r.legal &= rm_ok;
          end
          5'h0b: begin
            r.op = FP_SQRT;
            r.fu = FU_FDIV;
            r.check_rm = 1;
            r.legal &= rm_ok && (x[24:20] == 0);
          end
          5'h04: begin
            r.fu = FU_FMISC;
            r.rs2_valid = 1;
            r.rs2_fp = 1;
            r.legal &= (f3 <= 2);
            r.op = FP_SGNJ + f3;
          end
          5'h05: begin
            r.fu = FU_FMISC;
            r.rs2_valid = 1;
            r.rs2_fp = 1;
            r.legal &= (f3 <= 1);
            r.op = FP_MIN + f3;
          end
          5'h14: begin
            r.fu = FU_FMISC;
            r.rs2_valid = 1;
            r.rs2_fp = 1;
            r.rd_fp = 0;
            r.legal &= (f3 <= 2);
            r.op = (f3 == 2) ? FP_EQ : (f3 == 1) ? FP_LT : FP_LE;
          end
          5'h08: begin
            r.fu = FU_FCVT;
            r.op = FP_CVT_F_F;
            r.check_rm = 1;
            r.check_imm = 1;
            r.imm = {29'b0, x[20], 2'b0};
            r.legal &= rm_ok && (x[24:20] == {4'b0, ~x[25]});
          end
          5'h18: begin
            r.fu = FU_FCVT;
            r.op = FP_CVT_I_F;
            r.check_rm = 1;
            r.check_imm = 1;
            r.imm = {29'b0, x[25], x[21:20]};
            r.rd_fp = 0;
            r.legal &= rm_ok && (x[24:22] == 0);
          end
          5'h1a: begin
            r.fu = FU_I2F;
            r.op = FP_CVT_F_I;
            r.check_rm = 1;
            r.check_imm = 1;
            r.imm = {30'b0, x[21:20]};
            r.rs1_fp = 0;
            r.legal &= rm_ok && (x[24:22] == 0);
          end
          5'h1c: begin
            r.fu = FU_FMISC;
            r.rd_fp = 0;
            r.legal &= (x[24:20] == 0) && (f3 <= 1);
            r.op = (f3 == 0) ? FP_MV_X_F : FP_CLASS;
          end
          5'h1e: begin
            r.fu = FU_I2F;
            r.op = FP_MV_F_X;
            r.rs1_fp = 0;
            r.legal &= (x[24:20] == 0) && (f3 == 0);
          end
          default: r.legal = 0;
        endcase
      end
      7'h73: begin
        r.serialize = 1;
        r.check_imm = 0;
        if (f3 == 0) begin
          r.fu = FU_SYSTEM;
          case (x)
            32'h00000073: r.op = SYS_ECALL;
            32'h00100073: r.op = SYS_EBREAK;
            32'h30200073: begin
              r.op = SYS_MRET;
              r.legal = (priv == PRIV_M);
            end
            32'h10200073: begin
              r.op = SYS_SRET;
              r.legal = (priv != PRIV_U);
            end
            32'h10500073: r.op = SYS_WFI;
            default: begin
              if (f7 == 7'h09 && x[11:7] == 0) begin
                r.op = SYS_SFENCE_VMA;
                r.rs1_valid = 1;
                r.rs2_valid = 1;
                r.legal = (priv != PRIV_U);
              end else begin
                r.legal = 0;
              end
            end
          endcase
        end else if (f3 == 4) begin
          r.legal = 0;
        end else begin
          r.fu = FU_CSR;
          r.op = (f3 & 3) - 1;
          r.csr_addr = x[31:20];
          r.check_imm = 1;
          r.imm = {26'b0, f3[2], x[19:15]};
          r.rs1_valid = !f3[2];
          r.rd_valid = 1;
        end
      end
      default: r.legal = 0;
    endcase
    if (r.fu == FU_LOAD && r.rd_fp || r.fu == FU_STORE && r.rs2_fp) begin
      r.check_fmt = 1;
      r.fp_fmt = fp_fmt_e'(f3[0]);
    end
    if (!r.rd_fp && r.rd == 0) r.rd_valid = 0;
    return r;
  endfunction

endpackage
