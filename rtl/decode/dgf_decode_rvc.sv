module dgf_decode_rvc (
    input  logic [15:0] parcel,
    output logic [31:0] insn,
    output logic        illegal
);

  localparam logic [6:0] OpLoad = 7'b0000011;
  localparam logic [6:0] OpLoadFp = 7'b0000111;
  localparam logic [6:0] OpImm = 7'b0010011;
  localparam logic [6:0] OpImm32 = 7'b0011011;
  localparam logic [6:0] OpStore = 7'b0100011;
  localparam logic [6:0] OpStoreFp = 7'b0100111;
  localparam logic [6:0] OpReg = 7'b0110011;
  localparam logic [6:0] OpLui = 7'b0110111;
  localparam logic [6:0] OpReg32 = 7'b0111011;
  localparam logic [6:0] OpBranch = 7'b1100011;
  localparam logic [6:0] OpJalr = 7'b1100111;
  localparam logic [6:0] OpJal = 7'b1101111;
  localparam logic [31:0] Ebreak = 32'h0010_0073;
  localparam logic [4:0] RegSp = 5'd2;
  localparam logic [4:0] RegRa = 5'd1;

  logic [ 4:0] rd_full;
  logic [ 4:0] rs2_full;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 4:0] rs2_short;
  logic [11:0] imm6;
  logic [11:0] addi4spn_imm;
  logic [11:0] word_offset;
  logic [11:0] double_offset;
  logic [11:0] lwsp_offset;
  logic [11:0] ldsp_offset;
  logic [11:0] swsp_offset;
  logic [11:0] sdsp_offset;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  // offsets keep bit 0, always zero, so that their bit numbers match the encoding
  /* verilator lint_off UNUSEDSIGNAL */
  logic [20:0] jump_offset;
  logic [12:0] branch_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  // register fields
  assign rd_full = parcel[11:7];
  assign rs2_full = parcel[6:2];
  assign rd_short = {2'b01, parcel[4:2]};
  assign rs1_short = {2'b01, parcel[9:7]};
  assign rs2_short = {2'b01, parcel[4:2]};

  // immediates
  assign imm6 = {{6{parcel[12]}}, parcel[12], parcel[6:2]};
  assign addi4spn_imm = {2'b00, parcel[10:7], parcel[12:11], parcel[5], parcel[6], 2'b00};
  assign word_offset = {5'b0, parcel[5], parcel[12:10], parcel[6], 2'b00};
  assign double_offset = {4'b0, parcel[6:5], parcel[12:10], 3'b000};
  assign lwsp_offset = {4'b0, parcel[3:2], parcel[12], parcel[6:4], 2'b00};
  assign ldsp_offset = {3'b0, parcel[4:2], parcel[12], parcel[6:5], 3'b000};
  assign swsp_offset = {4'b0, parcel[8:7], parcel[12:9], 2'b00};
  assign sdsp_offset = {3'b0, parcel[9:7], parcel[12:10], 3'b000};
  assign addi16sp_imm = {{3{parcel[12]}}, parcel[4:3], parcel[5], parcel[2], parcel[6], 4'b0000};
  assign lui_imm = {{14{parcel[12]}}, parcel[12], parcel[6:2]};
  assign jump_offset = {
    {10{parcel[12]}},
    parcel[8],
    parcel[10:9],
    parcel[6],
    parcel[7],
    parcel[2],
    parcel[11],
    parcel[5:3],
    1'b0
  };
  assign branch_offset = {
    {5{parcel[12]}}, parcel[6:5], parcel[2], parcel[11:10], parcel[4:3], 1'b0
  };

  always_comb begin
    insn    = 32'h0000_0013;
    illegal = 1'b0;
    unique case (parcel[1:0])
      2'b00: begin
        unique case (parcel[15:13])
          3'b000: begin
            insn    = {addi4spn_imm, RegSp, 3'b000, rd_short, OpImm};
            illegal = (addi4spn_imm == '0);
          end
          3'b001:  insn = {double_offset, rs1_short, 3'b011, rd_short, OpLoadFp};
          3'b010:  insn = {word_offset, rs1_short, 3'b010, rd_short, OpLoad};
          3'b011:  insn = {double_offset, rs1_short, 3'b011, rd_short, OpLoad};
          3'b101: begin
            insn = {
              double_offset[11:5], rs2_short, rs1_short, 3'b011, double_offset[4:0], OpStoreFp
            };
          end
          3'b110: begin
            insn = {word_offset[11:5], rs2_short, rs1_short, 3'b010, word_offset[4:0], OpStore};
          end
          3'b111: begin
            insn = {double_offset[11:5], rs2_short, rs1_short, 3'b011, double_offset[4:0], OpStore};
          end
          default: illegal = 1'b1;
        endcase
      end
      2'b01: begin
        unique case (parcel[15:13])
          3'b000: insn = {imm6, rd_full, 3'b000, rd_full, OpImm};
          3'b001: begin
            insn    = {imm6, rd_full, 3'b000, rd_full, OpImm32};
            illegal = (rd_full == '0);
          end
          3'b010: insn = {imm6, 5'd0, 3'b000, rd_full, OpImm};
          3'b011: begin
            if (rd_full == RegSp) begin
              insn    = {addi16sp_imm, RegSp, 3'b000, RegSp, OpImm};
              illegal = (addi16sp_imm == '0);
            end else begin
              insn    = {lui_imm, rd_full, OpLui};
              illegal = ({parcel[12], parcel[6:2]} == '0);
            end
          end
          3'b100: begin
            unique case (parcel[11:10])
              2'b00:
              insn = {6'b000000, parcel[12], parcel[6:2], rs1_short, 3'b101, rs1_short, OpImm};
              2'b01:
              insn = {6'b010000, parcel[12], parcel[6:2], rs1_short, 3'b101, rs1_short, OpImm};
              2'b10: insn = {imm6, rs1_short, 3'b111, rs1_short, OpImm};
              default: begin
                unique case ({
                  parcel[12], parcel[6:5]
                })
                  3'b000:  insn = {7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OpReg};
                  3'b001:  insn = {7'b0000000, rs2_short, rs1_short, 3'b100, rs1_short, OpReg};
                  3'b010:  insn = {7'b0000000, rs2_short, rs1_short, 3'b110, rs1_short, OpReg};
                  3'b011:  insn = {7'b0000000, rs2_short, rs1_short, 3'b111, rs1_short, OpReg};
                  3'b100:  insn = {7'b0100000, rs2_short, rs1_short, 3'b000, rs1_short, OpReg32};
                  3'b101:  insn = {7'b0000000, rs2_short, rs1_short, 3'b000, rs1_short, OpReg32};
                  default: illegal = 1'b1;
                endcase
              end
            endcase
          end
          3'b101: begin
            insn = {
              jump_offset[20], jump_offset[10:1], jump_offset[11], jump_offset[19:12], 5'd0, OpJal
            };
          end
          3'b110: begin
            insn = {
              branch_offset[12],
              branch_offset[10:5],
              5'd0,
              rs1_short,
              3'b000,
              branch_offset[4:1],
              branch_offset[11],
              OpBranch
            };
          end
          default: begin
            insn = {
              branch_offset[12],
              branch_offset[10:5],
              5'd0,
              rs1_short,
              3'b001,
              branch_offset[4:1],
              branch_offset[11],
              OpBranch
            };
          end
        endcase
      end
      2'b10: begin
        unique case (parcel[15:13])
          3'b000: insn = {6'b000000, parcel[12], parcel[6:2], rd_full, 3'b001, rd_full, OpImm};
          3'b001: insn = {ldsp_offset, RegSp, 3'b011, rd_full, OpLoadFp};
          3'b010: begin
            insn    = {lwsp_offset, RegSp, 3'b010, rd_full, OpLoad};
            illegal = (rd_full == '0);
          end
          3'b011: begin
            insn    = {ldsp_offset, RegSp, 3'b011, rd_full, OpLoad};
            illegal = (rd_full == '0);
          end
          3'b100: begin
            if (!parcel[12]) begin
              if (rs2_full == '0) begin
                insn    = {12'd0, rd_full, 3'b000, 5'd0, OpJalr};
                illegal = (rd_full == '0);
              end else begin
                insn = {7'b0000000, rs2_full, 5'd0, 3'b000, rd_full, OpReg};
              end
            end else if (rs2_full == '0) begin
              if (rd_full == '0) begin
                insn = Ebreak;
              end else begin
                insn = {12'd0, rd_full, 3'b000, RegRa, OpJalr};
              end
            end else begin
              insn = {7'b0000000, rs2_full, rd_full, 3'b000, rd_full, OpReg};
            end
          end
          3'b101: begin
            insn = {sdsp_offset[11:5], rs2_full, RegSp, 3'b011, sdsp_offset[4:0], OpStoreFp};
          end
          3'b110: begin
            insn = {swsp_offset[11:5], rs2_full, RegSp, 3'b010, swsp_offset[4:0], OpStore};
          end
          default: begin
            insn = {sdsp_offset[11:5], rs2_full, RegSp, 3'b011, sdsp_offset[4:0], OpStore};
          end
        endcase
      end
      default: illegal = 1'b1;
    endcase
  end

endmodule
