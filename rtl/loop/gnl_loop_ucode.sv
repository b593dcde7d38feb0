// Micro-operation table of the loop engine. Operations are in program order,
// branch targets are absolute table addresses, and the scoreboard in
// gnl_loop_core takes care of every latency.
module gnl_loop_ucode
  import gnl_loop_pkg::*;
(
    input  logic [PC_W-1:0] i_pc,
    output uop_t            o_uop
);

  /* verilator lint_off UNUSEDSIGNAL */  // register numbers are written as plain integers
  function automatic uop_t op(uop_e kind, int rd, int ra, int rb, int imm);
    uop_t u;
    u.op  = kind;
    u.rd  = RA_W'(rd);
    u.ra  = RA_W'(ra);
    u.rb  = RA_W'(rb);
    u.imm = IMM_W'(imm);
    return u;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    case (i_pc)
      // Update task
      10'd0:  o_uop = op(U_LD, 1, 0, 0, W_GEN);
      10'd1:  o_uop = op(U_MOVF, 2, 0, 0, F_DUMP_GEN);
      10'd2:  o_uop = op(U_LD, 9, 0, 0, W_LOCKM);
      10'd3:  o_uop = op(U_LD, 10, 0, 0, W_CN0);
      10'd4:  o_uop = op(U_MOVF, 11, 0, 0, F_LOCK_THRESH);
      10'd5:  o_uop = op(U_MOVF, 8, 0, 0, F_DUMP_PARTIAL);
      10'd6:  o_uop = op(U_MOVF, 3, 0, 0, F_TAP_I0 + 3);
      10'd7:  o_uop = op(U_MOVF, 4, 0, 0, F_TAP_Q0 + 3);
      10'd8:  o_uop = op(U_LD, 12, 0, 0, W_PI);
      10'd9:  o_uop = op(U_LD, 13, 0, 0, W_PQ);
      10'd10: o_uop = op(U_SUB, 2, 2, 1, 0);
      10'd11: o_uop = op(U_SLT, 5, 11, 9, 0);
      10'd12: o_uop = op(U_BNZ, 0, 2, 0, 293);  // to record only
      10'd13: o_uop = op(U_BNZ, 0, 8, 0, 293);  // to record only

      // Carrier loop
      10'd14: o_uop = op(U_ATAN, 6, 3, 4, 0);
      10'd15: o_uop = op(U_MUL, 14, 12, 4, 0);
      10'd16: o_uop = op(U_MUL, 15, 13, 3, 0);
      10'd17: o_uop = op(U_MUL, 16, 12, 3, 0);
      10'd18: o_uop = op(U_MUL, 17, 13, 4, 0);
      10'd19: o_uop = op(U_MOVF, 20, 0, 0, F_FLL_EN);
      10'd20: o_uop = op(U_MOVF, 21, 0, 0, F_PLL_K2);
      10'd21: o_uop = op(U_MOVF, 22, 0, 0, F_FLL_K1);
      10'd22: o_uop = op(U_MOVF, 23, 0, 0, F_PLL_K1);
      10'd23: o_uop = op(U_LD, 24, 0, 0, W_FREQ);
      10'd24: o_uop = op(U_SUB, 14, 14, 15, 0);
      10'd25: o_uop = op(U_ADD, 16, 16, 17, 0);
      10'd26: o_uop = op(U_MUL, 21, 21, 6, 12);
      10'd27: o_uop = op(U_MUL, 23, 23, 6, 12);
      10'd28: o_uop = op(U_ATAN, 18, 16, 14, 0);

      // Code loop squares while the CORDIC runs
      10'd29: o_uop = op(U_MOVF, 26, 0, 0, F_TAP_I0 + 2);
      10'd30: o_uop = op(U_MOVF, 27, 0, 0, F_TAP_Q0 + 2);
      10'd31: o_uop = op(U_MOVF, 28, 0, 0, F_TAP_I0 + 4);
      10'd32: o_uop = op(U_MOVF, 29, 0, 0, F_TAP_Q0 + 4);
      10'd33: o_uop = op(U_MUL, 26, 26, 26, 0);
      10'd34: o_uop = op(U_MUL, 27, 27, 27, 0);
      10'd35: o_uop = op(U_MUL, 28, 28, 28, 0);
      10'd36: o_uop = op(U_MUL, 29, 29, 29, 0);
      10'd37: o_uop = op(U_ADD, 24, 24, 21, 0);
      10'd38: o_uop = op(U_ADD, 26, 26, 27, 0);
      10'd39: o_uop = op(U_ADD, 28, 28, 29, 0);
      10'd40: o_uop = op(U_SUB, 27, 26, 28, 0);
      10'd41: o_uop = op(U_ADD, 29, 26, 28, 0);
      10'd42: o_uop = op(U_DIV, 30, 27, 29, 0);
      10'd43: o_uop = op(U_MUL, 22, 22, 18, 4);
      10'd44: o_uop = op(U_MASK, 22, 22, 20, 0);
      10'd45: o_uop = op(U_ADD, 24, 24, 22, 0);
      10'd46: o_uop = op(U_ST, 0, 24, 0, W_FREQ);
      10'd47: o_uop = op(U_SRA, 25, 24, 0, 8);
      10'd48: o_uop = op(U_ADD, 25, 25, 23, 0);
      10'd49: o_uop = op(U_SAT, 25, 25, 0, 32);
      10'd50: o_uop = op(U_ST, 0, 25, 0, W_RATE);
      10'd51: o_uop = op(U_MOVF, 2, 0, 0, F_BAND);
      10'd52: o_uop = op(U_LI, 15, 0, 0, AID_L1);
      10'd53: o_uop = op(U_LI, 17, 0, 0, AID_L5);
      10'd54: o_uop = op(U_CMOV, 15, 17, 2, 0);
      10'd55: o_uop = op(U_MUL, 15, 25, 15, 37);
      10'd56: o_uop = op(U_LD, 17, 0, 0, W_CBASE);
      10'd57: o_uop = op(U_MOVF, 19, 0, 0, F_DLL_K1);
      10'd58: o_uop = op(U_MUL, 19, 19, 30, 12);
      10'd59: o_uop = op(U_ST, 0, 30, 0, W_DLLD);
      10'd60: o_uop = op(U_ADD, 15, 15, 17, 0);
      10'd61: o_uop = op(U_ADD, 15, 15, 19, 0);
      10'd62: o_uop = op(U_SATU, 15, 15, 0, 32);
      10'd63: o_uop = op(U_OUT, 0, 25, 0, O_UPD_CARR);
      10'd64: o_uop = op(U_OUT, 0, 15, 0, O_UPD_CODE);
      10'd65: o_uop = op(U_EMIT, 0, 0, 0, E_UPD);

      // Bit synchronization
      10'd66: o_uop = op(U_LD, 26, 0, 0, W_SYNC);
      10'd67: o_uop = op(U_LD, 27, 0, 0, W_BIN);
      10'd68: o_uop = op(U_SLT, 16, 3, 0, 0);
      10'd69: o_uop = op(U_SLT, 17, 12, 0, 0);
      10'd70: o_uop = op(U_SUB, 16, 16, 17, 0);
      10'd71: o_uop = op(U_ANDI, 28, 26, 0, 32);
      10'd72: o_uop = op(U_BZ, 0, 5, 0, 97);  // to bit position
      10'd73: o_uop = op(U_BNZ, 0, 28, 0, 97);  // to bit position
      10'd74: o_uop = op(U_BZ, 0, 16, 0, 97);  // to bit position
      10'd75: o_uop = op(U_SRA, 29, 27, 0, 3);
      10'd76: o_uop = op(U_ANDI, 30, 27, 0, 7);
      10'd77: o_uop = op(U_SLL, 31, 30, 0, 1);
      10'd78: o_uop = op(U_SLL, 30, 30, 0, 2);
      10'd79: o_uop = op(U_LDX, 16, 0, 29, W_HIST);
      10'd80: o_uop = op(U_ADD, 30, 30, 31, 0);
      10'd81: o_uop = op(U_LI, 17, 0, 0, 1);
      10'd82: o_uop = op(U_SLLV, 17, 17, 30, 0);
      10'd83: o_uop = op(U_ADD, 16, 16, 17, 0);
      10'd84: o_uop = op(U_STX, 0, 16, 29, W_HIST);
      10'd85: o_uop = op(U_SRAV, 17, 16, 30, 0);
      10'd86: o_uop = op(U_ANDI, 17, 17, 0, 63);
      10'd87: o_uop = op(U_ADDI, 17, 17, 0, -BS_COUNT);
      10'd88: o_uop = op(U_BLTZ, 0, 17, 0, 97);  // to bit position
      10'd89: o_uop = op(U_ADDI, 26, 27, 0, 32);
      10'd90: o_uop = op(U_ST, 0, 26, 0, W_SYNC);
      10'd91: o_uop = op(U_ST, 0, 0, 0, W_SI);
      10'd92: o_uop = op(U_ST, 0, 0, 0, W_SQ);
      10'd93: o_uop = op(U_ST, 0, 0, 0, W_WBP);
      10'd94: o_uop = op(U_ST, 0, 0, 0, W_HS);
      10'd95: o_uop = op(U_ST, 0, 0, 0, W_HM);
      10'd96: o_uop = op(U_ST, 0, 0, 0, W_HA);

      // Position in the bit
      10'd97:  o_uop = op(U_ANDI, 28, 26, 0, 32);
      10'd98:  o_uop = op(U_ANDI, 29, 26, 0, 31);
      10'd99:  o_uop = op(U_SUB, 30, 27, 29, 0);
      10'd100: o_uop = op(U_ADDI, 31, 30, 0, 20);
      10'd101: o_uop = op(U_SLT, 16, 30, 0, 0);
      10'd102: o_uop = op(U_CMOV, 30, 31, 16, 0);
      10'd103: o_uop = op(U_LI, 31, 0, 0, NH20);
      10'd104: o_uop = op(U_SRAV, 31, 31, 30, 0);
      10'd105: o_uop = op(U_ANDI, 31, 31, 0, 1);
      10'd106: o_uop = op(U_MASK, 31, 31, 2, 0);
      10'd107: o_uop = op(U_MASK, 31, 31, 28, 0);
      10'd108: o_uop = op(U_SUB, 16, 0, 31, 0);
      10'd109: o_uop = op(U_SGN, 16, 3, 16, 0);
      10'd110: o_uop = op(U_SUB, 17, 0, 31, 0);
      10'd111: o_uop = op(U_SGN, 17, 4, 17, 0);

      // Block sums
      10'd112: o_uop = op(U_LD, 18, 0, 0, W_SI);
      10'd113: o_uop = op(U_LD, 19, 0, 0, W_SQ);
      10'd114: o_uop = op(U_LD, 20, 0, 0, W_WBP);
      10'd115: o_uop = op(U_MUL, 21, 3, 3, 0);
      10'd116: o_uop = op(U_MUL, 22, 4, 4, 0);
      10'd117: o_uop = op(U_LD, 23, 0, 0, W_HS);
      10'd118: o_uop = op(U_LD, 24, 0, 0, W_HM);
      10'd119: o_uop = op(U_ADD, 18, 18, 16, 0);
      10'd120: o_uop = op(U_ADD, 19, 19, 17, 0);
      10'd121: o_uop = op(U_ADD, 21, 21, 22, 0);
      10'd122: o_uop = op(U_ADD, 20, 20, 21, 0);
      10'd123: o_uop = op(U_ADDI, 2, 30, 0, -19);
      10'd124: o_uop = op(U_BNZ, 0, 2, 0, 172);  // to block store
      10'd125: o_uop = op(U_SRA, 21, 18, 0, 4);
      10'd126: o_uop = op(U_SRA, 22, 19, 0, 4);
      10'd127: o_uop = op(U_MUL, 21, 21, 21, 0);
      10'd128: o_uop = op(U_MUL, 22, 22, 22, 0);
      10'd129: o_uop = op(U_SRA, 25, 20, 0, 8);
      10'd130: o_uop = op(U_SLL, 31, 25, 0, 4);
      10'd131: o_uop = op(U_SLL, 25, 25, 0, 2);
      10'd132: o_uop = op(U_ADD, 25, 25, 31, 0);
      10'd133: o_uop = op(U_SUB, 31, 21, 22, 0);
      10'd134: o_uop = op(U_ADD, 21, 21, 22, 0);
      10'd135: o_uop = op(U_DIV, 22, 21, 25, 0);
      10'd136: o_uop = op(U_DIV, 31, 31, 21, 0);
      10'd137: o_uop = op(U_LD, 25, 0, 0, W_MU);
      10'd138: o_uop = op(U_SUB, 2, 22, 25, 0);
      10'd139: o_uop = op(U_SRA, 2, 2, 0, 3);
      10'd140: o_uop = op(U_ADD, 2, 25, 2, 0);
      10'd141: o_uop = op(U_SLT, 21, 25, 0, 0);
      10'd142: o_uop = op(U_CMOV, 2, 22, 21, 0);
      10'd143: o_uop = op(U_ST, 0, 2, 0, W_MU);
      10'd144: o_uop = op(U_SLL, 21, 2, 0, 4);
      10'd145: o_uop = op(U_SLL, 2, 2, 0, 2);
      10'd146: o_uop = op(U_ADD, 21, 21, 2, 0);
      10'd147: o_uop = op(U_ADDI, 22, 21, 0, -65536);
      10'd148: o_uop = op(U_LI, 25, 0, 0, 1310720);
      10'd149: o_uop = op(U_SUB, 25, 25, 21, 0);
      10'd150: o_uop = op(U_LOG2, 21, 22, 0, 0);
      10'd151: o_uop = op(U_LOG2, 2, 25, 0, 0);
      10'd152: o_uop = op(U_SUB, 21, 21, 2, 0);
      10'd153: o_uop = op(U_LI, 2, 0, 0, DB_SCALE);
      10'd154: o_uop = op(U_MUL, 21, 21, 2, 24);
      10'd155: o_uop = op(U_ADDI, 21, 21, 0, 7680);
      10'd156: o_uop = op(U_SATU, 21, 21, 0, 16);
      10'd157: o_uop = op(U_SLT, 2, 0, 22, 0);
      10'd158: o_uop = op(U_MASK, 21, 21, 2, 0);
      10'd159: o_uop = op(U_SLT, 2, 0, 25, 0);
      10'd160: o_uop = op(U_SEQ, 2, 2, 0, 0);
      10'd161: o_uop = op(U_LI, 22, 0, 0, 65535);
      10'd162: o_uop = op(U_CMOV, 21, 22, 2, 0);
      10'd163: o_uop = op(U_ADD, 10, 21, 0, 0);
      10'd164: o_uop = op(U_ST, 0, 10, 0, W_CN0);
      10'd165: o_uop = op(U_SUB, 2, 31, 9, 0);
      10'd166: o_uop = op(U_SRA, 2, 2, 0, 2);
      10'd167: o_uop = op(U_ADD, 9, 9, 2, 0);
      10'd168: o_uop = op(U_ST, 0, 9, 0, W_LOCKM);
      10'd169: o_uop = op(U_ADD, 18, 0, 0, 0);
      10'd170: o_uop = op(U_ADD, 19, 0, 0, 0);
      10'd171: o_uop = op(U_ADD, 20, 0, 0, 0);

      // Block store
      10'd172: o_uop = op(U_ST, 0, 18, 0, W_SI);
      10'd173: o_uop = op(U_ST, 0, 19, 0, W_SQ);
      10'd174: o_uop = op(U_ST, 0, 20, 0, W_WBP);

      // Half-cycle check
      10'd175: o_uop = op(U_BZ, 0, 28, 0, 204);  // to lock update
      10'd176: o_uop = op(U_ADD, 23, 23, 16, 0);
      10'd177: o_uop = op(U_ADD, 24, 24, 7, 0);
      10'd178: o_uop = op(U_ADDI, 2, 30, 0, -9);
      10'd179: o_uop = op(U_BZ, 0, 2, 0, 182);  // to half-bit end
      10'd180: o_uop = op(U_ADDI, 2, 30, 0, -19);
      10'd181: o_uop = op(U_BNZ, 0, 2, 0, 202);  // to half sums store

      // Half-bit end
      10'd182: o_uop = op(U_ABS, 21, 23, 0, 0);
      10'd183: o_uop = op(U_SLL, 21, 21, 0, 1);
      10'd184: o_uop = op(U_SLT, 21, 24, 21, 0);
      10'd185: o_uop = op(U_LI, 22, 0, 0, 1);
      10'd186: o_uop = op(U_SGN, 22, 22, 23, 0);
      10'd187: o_uop = op(U_MASK, 22, 22, 21, 0);
      10'd188: o_uop = op(U_ADD, 23, 0, 0, 0);
      10'd189: o_uop = op(U_ADD, 24, 0, 0, 0);
      10'd190: o_uop = op(U_ADDI, 2, 30, 0, -9);
      10'd191: o_uop = op(U_BNZ, 0, 2, 0, 194);  // to second half
      10'd192: o_uop = op(U_ST, 0, 22, 0, W_HA);
      10'd193: o_uop = op(U_J, 0, 0, 0, 202);  // to half sums store

      // Second half
      10'd194: o_uop = op(U_LD, 25, 0, 0, W_HA);
      10'd195: o_uop = op(U_LD, 31, 0, 0, W_SLIPS);
      10'd196: o_uop = op(U_MUL, 25, 25, 22, 0);
      10'd197: o_uop = op(U_SLT, 25, 25, 0, 0);
      10'd198: o_uop = op(U_ADD, 31, 31, 25, 0);
      10'd199: o_uop = op(U_SATU, 31, 31, 0, 16);
      10'd200: o_uop = op(U_ST, 0, 31, 0, W_SLIPS);
      10'd201: o_uop = op(U_ST, 0, 0, 0, W_HA);

      // Half sums store
      10'd202: o_uop = op(U_ST, 0, 23, 0, W_HS);
      10'd203: o_uop = op(U_ST, 0, 24, 0, W_HM);

      // Lock after this dump
      10'd204: o_uop = op(U_SLT, 5, 11, 9, 0);

      // Alpha trackers
      10'd205: o_uop = op(U_MOVF, 20, 0, 0, F_ALPHA);
      10'd206: o_uop = op(U_MOVF, 22, 0, 0, F_TAP_I0 + 2);
      10'd207: o_uop = op(U_MOVF, 23, 0, 0, F_TAP_I0 + 4);
      10'd208: o_uop = op(U_LD, 21, 0, 0, W_AMP + 3);
      10'd209: o_uop = op(U_LD, 24, 0, 0, W_AMP + 2);
      10'd210: o_uop = op(U_LD, 25, 0, 0, W_AMP + 4);
      10'd211: o_uop = op(U_SGN, 2, 3, 3, 0);
      10'd212: o_uop = op(U_SGN, 22, 22, 3, 0);
      10'd213: o_uop = op(U_SGN, 23, 23, 3, 0);
      10'd214: o_uop = op(U_SLL, 2, 2, 0, 8);
      10'd215: o_uop = op(U_SLL, 22, 22, 0, 8);
      10'd216: o_uop = op(U_SLL, 23, 23, 0, 8);
      10'd217: o_uop = op(U_SUB, 2, 2, 21, 0);
      10'd218: o_uop = op(U_SUB, 22, 22, 24, 0);
      10'd219: o_uop = op(U_SUB, 23, 23, 25, 0);
      10'd220: o_uop = op(U_SRAV, 2, 2, 20, 0);
      10'd221: o_uop = op(U_SRAV, 22, 22, 20, 0);
      10'd222: o_uop = op(U_SRAV, 23, 23, 20, 0);
      10'd223: o_uop = op(U_ADD, 21, 21, 2, 0);
      10'd224: o_uop = op(U_ADD, 24, 24, 22, 0);
      10'd225: o_uop = op(U_ADD, 25, 25, 23, 0);
      10'd226: o_uop = op(U_ST, 0, 21, 0, W_AMP + 3);
      10'd227: o_uop = op(U_ST, 0, 24, 0, W_AMP + 2);
      10'd228: o_uop = op(U_ST, 0, 25, 0, W_AMP + 4);
      10'd229: o_uop = op(U_MAX, 26, 24, 25, 0);
      10'd230: o_uop = op(U_MOVF, 2, 0, 0, F_MPMON);
      10'd231: o_uop = op(U_BZ, 0, 2, 0, 268);  // to sidelobe check
      10'd232: o_uop = op(U_MOVF, 16, 0, 0, F_TAP_I0 + 0);
      10'd233: o_uop = op(U_MOVF, 17, 0, 0, F_TAP_I0 + 1);
      10'd234: o_uop = op(U_MOVF, 18, 0, 0, F_TAP_I0 + 5);
      10'd235: o_uop = op(U_MOVF, 19, 0, 0, F_TAP_I0 + 6);
      10'd236: o_uop = op(U_LD, 27, 0, 0, W_AMP + 0);
      10'd237: o_uop = op(U_LD, 28, 0, 0, W_AMP + 1);
      10'd238: o_uop = op(U_LD, 29, 0, 0, W_AMP + 5);
      10'd239: o_uop = op(U_LD, 30, 0, 0, W_AMP + 6);
      10'd240: o_uop = op(U_SGN, 16, 16, 3, 0);
      10'd241: o_uop = op(U_SGN, 17, 17, 3, 0);
      10'd242: o_uop = op(U_SGN, 18, 18, 3, 0);
      10'd243: o_uop = op(U_SGN, 19, 19, 3, 0);
      10'd244: o_uop = op(U_SLL, 16, 16, 0, 8);
      10'd245: o_uop = op(U_SLL, 17, 17, 0, 8);
      10'd246: o_uop = op(U_SLL, 18, 18, 0, 8);
      10'd247: o_uop = op(U_SLL, 19, 19, 0, 8);
      10'd248: o_uop = op(U_SUB, 16, 16, 27, 0);
      10'd249: o_uop = op(U_SUB, 17, 17, 28, 0);
      10'd250: o_uop = op(U_SUB, 18, 18, 29, 0);
      10'd251: o_uop = op(U_SUB, 19, 19, 30, 0);
      10'd252: o_uop = op(U_SRAV, 16, 16, 20, 0);
      10'd253: o_uop = op(U_SRAV, 17, 17, 20, 0);
      10'd254: o_uop = op(U_SRAV, 18, 18, 20, 0);
      10'd255: o_uop = op(U_SRAV, 19, 19, 20, 0);
      10'd256: o_uop = op(U_ADD, 27, 27, 16, 0);
      10'd257: o_uop = op(U_ADD, 28, 28, 17, 0);
      10'd258: o_uop = op(U_ADD, 29, 29, 18, 0);
      10'd259: o_uop = op(U_ADD, 30, 30, 19, 0);
      10'd260: o_uop = op(U_ST, 0, 27, 0, W_AMP + 0);
      10'd261: o_uop = op(U_ST, 0, 28, 0, W_AMP + 1);
      10'd262: o_uop = op(U_ST, 0, 29, 0, W_AMP + 5);
      10'd263: o_uop = op(U_ST, 0, 30, 0, W_AMP + 6);
      10'd264: o_uop = op(U_MAX, 27, 27, 28, 0);
      10'd265: o_uop = op(U_MAX, 29, 29, 30, 0);
      10'd266: o_uop = op(U_MAX, 27, 27, 29, 0);
      10'd267: o_uop = op(U_MAX, 26, 26, 27, 0);

      // Sidelobe check
      10'd268: o_uop = op(U_LD, 2, 0, 0, W_FALSE);
      10'd269: o_uop = op(U_SRA, 22, 21, 0, 3);
      10'd270: o_uop = op(U_ADD, 22, 21, 22, 0);
      10'd271: o_uop = op(U_SLT, 22, 22, 26, 0);
      10'd272: o_uop = op(U_MASK, 22, 22, 5, 0);
      10'd273: o_uop = op(U_OR, 2, 2, 22, 0);
      10'd274: o_uop = op(U_ST, 0, 2, 0, W_FALSE);

      // Confirmation
      10'd275: o_uop = op(U_LD, 2, 0, 0, W_CONF);
      10'd276: o_uop = op(U_ANDI, 22, 2, 0, 16);
      10'd277: o_uop = op(U_MASK, 22, 22, 5, 0);
      10'd278: o_uop = op(U_BZ, 0, 22, 0, 283);  // to bookkeeping
      10'd279: o_uop = op(U_ANDI, 23, 2, 0, 7);
      10'd280: o_uop = op(U_OUT, 0, 23, 0, O_CONF_JOB);
      10'd281: o_uop = op(U_EMIT, 0, 0, 0, E_CONFIRM);
      10'd282: o_uop = op(U_ST, 0, 0, 0, W_CONF);

      // Bookkeeping
      10'd283: o_uop = op(U_LD, 27, 0, 0, W_BIN);
      10'd284: o_uop = op(U_ADDI, 27, 27, 0, 1);
      10'd285: o_uop = op(U_ADDI, 2, 27, 0, -20);
      10'd286: o_uop = op(U_SEQ, 2, 2, 0, 0);
      10'd287: o_uop = op(U_CMOV, 27, 0, 2, 0);
      10'd288: o_uop = op(U_ST, 0, 27, 0, W_BIN);
      10'd289: o_uop = op(U_ST, 0, 3, 0, W_PI);
      10'd290: o_uop = op(U_ST, 0, 4, 0, W_PQ);
      10'd291: o_uop = op(U_MOVF, 2, 0, 0, F_DUMP_SC);
      10'd292: o_uop = op(U_ST, 0, 2, 0, W_LASTSC);

      // Correlation record
      10'd293: o_uop = op(U_OUT, 0, 5, 0, O_CORR_LOCKED);
      10'd294: o_uop = op(U_OUT, 0, 10, 0, O_CORR_CN0);
      10'd295: o_uop = op(U_EMIT, 0, 0, 0, E_CORR);
      10'd296: o_uop = op(U_END, 0, 0, 0, 0);

      // Reinit task
      10'd297: o_uop = op(U_MOVF, 1, 0, 0, F_RI_GEN);
      10'd298: o_uop = op(U_MOVF, 2, 0, 0, F_RI_CARR);
      10'd299: o_uop = op(U_MOVF, 3, 0, 0, F_RI_CODE);
      10'd300: o_uop = op(U_MOVF, 4, 0, 0, F_RI_SWEEP);
      10'd301: o_uop = op(U_MOVF, 5, 0, 0, F_BAND);
      10'd302: o_uop = op(U_LI, 7, 0, 0, AID_L1);
      10'd303: o_uop = op(U_LI, 8, 0, 0, AID_L5);
      10'd304: o_uop = op(U_LD, 10, 0, 0, W_SYNC);
      10'd305: o_uop = op(U_LD, 13, 0, 0, W_CONF);
      10'd306: o_uop = op(U_ST, 0, 1, 0, W_GEN);
      10'd307: o_uop = op(U_ST, 0, 2, 0, W_RATE);
      10'd308: o_uop = op(U_CMOV, 7, 8, 5, 0);
      10'd309: o_uop = op(U_SLL, 6, 2, 0, 8);
      10'd310: o_uop = op(U_MUL, 7, 2, 7, 37);
      10'd311: o_uop = op(U_ST, 0, 6, 0, W_FREQ);
      10'd312: o_uop = op(U_ST, 0, 0, 0, W_DLLD);
      10'd313: o_uop = op(U_ST, 0, 0, 0, W_PI);
      10'd314: o_uop = op(U_ST, 0, 0, 0, W_PQ);
      10'd315: o_uop = op(U_ST, 0, 0, 0, W_BIN);
      10'd316: o_uop = op(U_ST, 0, 0, 0, W_HIST + 0);
      10'd317: o_uop = op(U_ST, 0, 0, 0, W_HIST + 1);
      10'd318: o_uop = op(U_ST, 0, 0, 0, W_HIST + 2);
      10'd319: o_uop = op(U_ST, 0, 0, 0, W_SI);
      10'd320: o_uop = op(U_ST, 0, 0, 0, W_SQ);
      10'd321: o_uop = op(U_ST, 0, 0, 0, W_WBP);
      10'd322: o_uop = op(U_ST, 0, 0, 0, W_CN0);
      10'd323: o_uop = op(U_ST, 0, 0, 0, W_LOCKM);
      10'd324: o_uop = op(U_ST, 0, 0, 0, W_FALSE);
      10'd325: o_uop = op(U_ST, 0, 0, 0, W_SLIPS);
      10'd326: o_uop = op(U_ST, 0, 0, 0, W_HS);
      10'd327: o_uop = op(U_ST, 0, 0, 0, W_HM);
      10'd328: o_uop = op(U_ST, 0, 0, 0, W_HA);
      10'd329: o_uop = op(U_ST, 0, 0, 0, W_AMP + 0);
      10'd330: o_uop = op(U_ST, 0, 0, 0, W_AMP + 1);
      10'd331: o_uop = op(U_ST, 0, 0, 0, W_AMP + 2);
      10'd332: o_uop = op(U_ST, 0, 0, 0, W_AMP + 3);
      10'd333: o_uop = op(U_ST, 0, 0, 0, W_AMP + 4);
      10'd334: o_uop = op(U_ST, 0, 0, 0, W_AMP + 5);
      10'd335: o_uop = op(U_ST, 0, 0, 0, W_AMP + 6);
      10'd336: o_uop = op(U_ST, 0, 0, 0, W_LASTSC);
      10'd337: o_uop = op(U_LI, 9, 0, 0, -1);
      10'd338: o_uop = op(U_ST, 0, 9, 0, W_MU);
      10'd339: o_uop = op(U_SUB, 7, 3, 7, 0);
      10'd340: o_uop = op(U_ST, 0, 7, 0, W_CBASE);
      10'd341: o_uop = op(U_SEQ, 4, 4, 0, 0);
      10'd342: o_uop = op(U_ANDI, 11, 10, 0, 64);
      10'd343: o_uop = op(U_ANDI, 12, 10, 0, 63);
      10'd344: o_uop = op(U_MASK, 11, 11, 4, 0);
      10'd345: o_uop = op(U_MASK, 12, 12, 11, 0);
      10'd346: o_uop = op(U_ST, 0, 12, 0, W_SYNC);
      10'd347: o_uop = op(U_ANDI, 14, 13, 0, 32);
      10'd348: o_uop = op(U_ANDI, 15, 13, 0, 7);
      10'd349: o_uop = op(U_MASK, 14, 14, 4, 0);
      10'd350: o_uop = op(U_ADDI, 15, 15, 0, 16);
      10'd351: o_uop = op(U_MASK, 15, 15, 14, 0);
      10'd352: o_uop = op(U_ST, 0, 15, 0, W_CONF);
      10'd353: o_uop = op(U_END, 0, 0, 0, 0);

      // Handoff task
      10'd354: o_uop = op(U_MOVF, 1, 0, 0, F_HO_CENTRE);
      10'd355: o_uop = op(U_MOVF, 2, 0, 0, F_HO_DOPP);
      10'd356: o_uop = op(U_LI, 3, 0, 0, DOPP_STEP);
      10'd357: o_uop = op(U_MOVF, 6, 0, 0, F_ELAPSED);
      10'd358: o_uop = op(U_MOVF, 8, 0, 0, F_HO_BIN);
      10'd359: o_uop = op(U_LI, 7, 0, 0, MS_RECIP);
      10'd360: o_uop = op(U_SLL, 1, 1, 0, 7);
      10'd361: o_uop = op(U_MUL, 2, 2, 3, 0);
      10'd362: o_uop = op(U_SRA, 6, 6, 0, 3);
      10'd363: o_uop = op(U_SLL, 8, 8, 0, 1);
      10'd364: o_uop = op(U_MUL, 6, 6, 7, 42);
      10'd365: o_uop = op(U_LD, 17, 0, 0, W_GEN);
      10'd366: o_uop = op(U_MOVF, 18, 0, 0, F_HO_JOB);
      10'd367: o_uop = op(U_ADD, 1, 1, 2, 0);
      10'd368: o_uop = op(U_ADDI, 1, 1, 0, 128);
      10'd369: o_uop = op(U_SRA, 1, 1, 0, 8);
      10'd370: o_uop = op(U_SAT, 1, 1, 0, 32);
      10'd371: o_uop = op(U_LI, 4, 0, 0, AID_L1);
      10'd372: o_uop = op(U_MUL, 4, 1, 4, 37);
      10'd373: o_uop = op(U_ADDI, 6, 6, 0, 4);
      10'd374: o_uop = op(U_LI, 7, 0, 0, 4092);
      10'd375: o_uop = op(U_MUL, 6, 6, 7, 0);
      10'd376: o_uop = op(U_LI, 5, 0, 0, 1073741824);
      10'd377: o_uop = op(U_ADD, 5, 5, 4, 0);
      10'd378: o_uop = op(U_SUB, 6, 6, 8, 0);
      10'd379: o_uop = op(U_MUL, 9, 6, 4, 14);
      10'd380: o_uop = op(U_SLL, 10, 6, 0, 16);
      10'd381: o_uop = op(U_ADDI, 18, 18, 0, 32);
      10'd382: o_uop = op(U_ST, 0, 18, 0, W_CONF);
      10'd383: o_uop = op(U_SUB, 10, 10, 9, 0);
      10'd384: o_uop = op(U_LI, 11, 0, 0, 131071);
      10'd385: o_uop = op(U_ADD, 11, 10, 11, 0);
      10'd386: o_uop = op(U_SRA, 11, 11, 0, 17);
      10'd387: o_uop = op(U_SLL, 11, 11, 0, 1);
      10'd388: o_uop = op(U_SLL, 12, 11, 0, 16);
      10'd389: o_uop = op(U_MULL, 14, 1, 11, 0);
      10'd390: o_uop = op(U_SLL, 15, 11, 0, 3);
      10'd391: o_uop = op(U_SLL, 16, 11, 0, 1);
      10'd392: o_uop = op(U_SUB, 12, 12, 10, 0);
      10'd393: o_uop = op(U_MUL, 13, 12, 4, 16);
      10'd394: o_uop = op(U_ADD, 15, 15, 16, 0);
      10'd395: o_uop = op(U_OUT, 0, 15, 0, O_ST_OFFSET);
      10'd396: o_uop = op(U_SLL, 12, 12, 0, 14);
      10'd397: o_uop = op(U_ADD, 13, 13, 12, 0);
      10'd398: o_uop = op(U_OUT, 0, 1, 0, O_ST_CARR);
      10'd399: o_uop = op(U_OUT, 0, 5, 0, O_ST_CODE);
      10'd400: o_uop = op(U_OUT, 0, 14, 0, O_ST_PHASE);
      10'd401: o_uop = op(U_OUT, 0, 13, 0, O_ST_FRAC);
      10'd402: o_uop = op(U_OUT, 0, 17, 0, O_ST_GEN);
      10'd403: o_uop = op(U_OUT, 0, 0, 0, O_ST_REFUSED);
      10'd404: o_uop = op(U_EMIT, 0, 0, 0, E_START);
      10'd405: o_uop = op(U_END, 0, 0, 0, 0);

      // Seed task
      10'd406: o_uop = op(U_MOVF, 1, 0, 0, F_EN_L5);
      10'd407: o_uop = op(U_LD, 2, 0, 0, W_SYNC);
      10'd408: o_uop = op(U_LD, 3, 0, 0, W_RATE);
      10'd409: o_uop = op(U_LD, 6, 0, 0, W_LASTSC);
      10'd410: o_uop = op(U_LD, 20, 0, 0, W_BIN);
      10'd411: o_uop = op(U_MOVF, 7, 0, 0, F_SC);
      10'd412: o_uop = op(U_MOVF, 17, 0, 0, F_SEED_GEN);
      10'd413: o_uop = op(U_LI, 4, 0, 0, SEED_SCALE);
      10'd414: o_uop = op(U_ANDI, 21, 2, 0, 32);
      10'd415: o_uop = op(U_MASK, 21, 21, 1, 0);
      10'd416: o_uop = op(U_BZ, 0, 21, 0, 476);  // to refusal
      10'd417: o_uop = op(U_MUL, 3, 3, 4, 31);
      10'd418: o_uop = op(U_SUBW, 7, 7, 6, 0);
      10'd419: o_uop = op(U_SATU, 7, 7, 0, 28);
      10'd420: o_uop = op(U_LI, 4, 0, 0, AID_L5);
      10'd421: o_uop = op(U_LI, 9, 0, 0, MS_RECIP);
      10'd422: o_uop = op(U_SRA, 8, 7, 0, 3);
      10'd423: o_uop = op(U_MUL, 4, 3, 4, 37);
      10'd424: o_uop = op(U_MUL, 8, 8, 9, 42);
      10'd425: o_uop = op(U_LI, 5, 0, 0, 1073741824);
      10'd426: o_uop = op(U_SLL, 5, 5, 0, 1);
      10'd427: o_uop = op(U_ADD, 5, 5, 4, 0);
      10'd428: o_uop = op(U_ADDI, 8, 8, 0, 4);
      10'd429: o_uop = op(U_LI, 9, 0, 0, 10230);
      10'd430: o_uop = op(U_MUL, 9, 8, 9, 0);
      10'd431: o_uop = op(U_MOVF, 10, 0, 0, F_SEED_BIAS);
      10'd432: o_uop = op(U_ANDI, 22, 2, 0, 31);
      10'd433: o_uop = op(U_SUB, 22, 20, 22, 0);
      10'd434: o_uop = op(U_ADDI, 23, 22, 0, 20);
      10'd435: o_uop = op(U_SLT, 24, 22, 0, 0);
      10'd436: o_uop = op(U_CMOV, 22, 23, 24, 0);
      10'd437: o_uop = op(U_ADD, 22, 22, 8, 0);
      10'd438: o_uop = op(U_ADDI, 22, 22, 0, 1);
      10'd439: o_uop = op(U_LI, 23, 0, 0, MOD20_RECIP);
      10'd440: o_uop = op(U_MUL, 23, 22, 23, 20);
      10'd441: o_uop = op(U_SLL, 9, 9, 0, 16);
      10'd442: o_uop = op(U_SUB, 9, 9, 10, 0);
      10'd443: o_uop = op(U_SLL, 9, 9, 0, 1);
      10'd444: o_uop = op(U_SRA, 10, 9, 0, 16);
      10'd445: o_uop = op(U_MUL, 10, 10, 4, 15);
      10'd446: o_uop = op(U_LI, 24, 0, 0, 20);
      10'd447: o_uop = op(U_MUL, 23, 23, 24, 0);
      10'd448: o_uop = op(U_SUB, 9, 9, 10, 0);
      10'd449: o_uop = op(U_LI, 11, 0, 0, 131071);
      10'd450: o_uop = op(U_ADD, 11, 9, 11, 0);
      10'd451: o_uop = op(U_SRA, 11, 11, 0, 17);
      10'd452: o_uop = op(U_SLL, 11, 11, 0, 1);
      10'd453: o_uop = op(U_SUB, 22, 22, 23, 0);
      10'd454: o_uop = op(U_SLL, 12, 11, 0, 16);
      10'd455: o_uop = op(U_MULL, 14, 3, 11, 0);
      10'd456: o_uop = op(U_SLL, 15, 11, 0, 1);
      10'd457: o_uop = op(U_SUB, 12, 12, 9, 0);
      10'd458: o_uop = op(U_SUB, 15, 15, 7, 0);
      10'd459: o_uop = op(U_OUT, 0, 15, 0, O_ST_OFFSET);
      10'd460: o_uop = op(U_MUL, 13, 12, 4, 16);
      10'd461: o_uop = op(U_SUB, 23, 24, 22, 0);
      10'd462: o_uop = op(U_SEQ, 24, 22, 0, 0);
      10'd463: o_uop = op(U_CMOV, 23, 0, 24, 0);
      10'd464: o_uop = op(U_ADDI, 23, 23, 0, 96);
      10'd465: o_uop = op(U_ST, 0, 23, 0, W_SYNC + (1 << ALT_CH_BIT));
      10'd466: o_uop = op(U_SLL, 12, 12, 0, 15);
      10'd467: o_uop = op(U_ADD, 13, 13, 12, 0);
      10'd468: o_uop = op(U_OUT, 0, 3, 0, O_ST_CARR);
      10'd469: o_uop = op(U_OUT, 0, 5, 0, O_ST_CODE);
      10'd470: o_uop = op(U_OUT, 0, 14, 0, O_ST_PHASE);
      10'd471: o_uop = op(U_OUT, 0, 13, 0, O_ST_FRAC);
      10'd472: o_uop = op(U_OUT, 0, 17, 0, O_ST_GEN);
      10'd473: o_uop = op(U_OUT, 0, 0, 0, O_ST_REFUSED);
      10'd474: o_uop = op(U_EMIT, 0, 0, 0, E_START);
      10'd475: o_uop = op(U_END, 0, 0, 0, 0);

      // Refusal
      10'd476: o_uop = op(U_LI, 1, 0, 0, 1);
      10'd477: o_uop = op(U_OUT, 0, 0, 0, O_ST_OFFSET);
      10'd478: o_uop = op(U_OUT, 0, 0, 0, O_ST_CARR);
      10'd479: o_uop = op(U_OUT, 0, 0, 0, O_ST_CODE);
      10'd480: o_uop = op(U_OUT, 0, 0, 0, O_ST_PHASE);
      10'd481: o_uop = op(U_OUT, 0, 0, 0, O_ST_FRAC);
      10'd482: o_uop = op(U_OUT, 0, 17, 0, O_ST_GEN);
      10'd483: o_uop = op(U_OUT, 0, 1, 0, O_ST_REFUSED);
      10'd484: o_uop = op(U_EMIT, 0, 0, 0, E_START);
      10'd485: o_uop = op(U_END, 0, 0, 0, 0);

      // Status task
      10'd486: o_uop = op(U_LD, 1, 0, 0, W_LOCKM);
      10'd487: o_uop = op(U_MOVF, 2, 0, 0, F_LOCK_THRESH);
      10'd488: o_uop = op(U_LD, 3, 0, 0, W_SYNC);
      10'd489: o_uop = op(U_LD, 4, 0, 0, W_FALSE);
      10'd490: o_uop = op(U_LD, 5, 0, 0, W_CN0);
      10'd491: o_uop = op(U_LD, 6, 0, 0, W_SLIPS);
      10'd492: o_uop = op(U_LD, 7, 0, 0, W_PI);
      10'd493: o_uop = op(U_LD, 8, 0, 0, W_PQ);
      10'd494: o_uop = op(U_LD, 9, 0, 0, W_RATE);
      10'd495: o_uop = op(U_LD, 10, 0, 0, W_DLLD);
      10'd496: o_uop = op(U_LD, 11, 0, 0, W_AMP + 0);
      10'd497: o_uop = op(U_LD, 12, 0, 0, W_AMP + 1);
      10'd498: o_uop = op(U_LD, 13, 0, 0, W_AMP + 2);
      10'd499: o_uop = op(U_LD, 14, 0, 0, W_AMP + 3);
      10'd500: o_uop = op(U_LD, 15, 0, 0, W_AMP + 4);
      10'd501: o_uop = op(U_LD, 16, 0, 0, W_AMP + 5);
      10'd502: o_uop = op(U_LD, 17, 0, 0, W_AMP + 6);
      10'd503: o_uop = op(U_SLT, 1, 2, 1, 0);
      10'd504: o_uop = op(U_SRA, 3, 3, 0, 5);
      10'd505: o_uop = op(U_ANDI, 3, 3, 0, 1);
      10'd506: o_uop = op(U_OUT, 0, 4, 0, O_S_FALSE);
      10'd507: o_uop = op(U_OUT, 0, 5, 0, O_S_CN0);
      10'd508: o_uop = op(U_OUT, 0, 6, 0, O_S_SLIPS);
      10'd509: o_uop = op(U_OUT, 0, 7, 0, O_S_PI);
      10'd510: o_uop = op(U_OUT, 0, 8, 0, O_S_PQ);
      10'd511: o_uop = op(U_OUT, 0, 9, 0, O_S_CARR);
      10'd512: o_uop = op(U_OUT, 0, 10, 0, O_S_CODE);
      10'd513: o_uop = op(U_OUT, 0, 1, 0, O_S_LOCKED);
      10'd514: o_uop = op(U_OUT, 0, 3, 0, O_S_BSYNC);
      10'd515: o_uop = op(U_ADD, 18, 15, 16, 0);
      10'd516: o_uop = op(U_ADD, 19, 11, 12, 0);
      10'd517: o_uop = op(U_SRA, 20, 11, 0, 12);
      10'd518: o_uop = op(U_SRA, 21, 12, 0, 12);
      10'd519: o_uop = op(U_SRA, 22, 13, 0, 12);
      10'd520: o_uop = op(U_SRA, 23, 14, 0, 12);
      10'd521: o_uop = op(U_SRA, 24, 15, 0, 12);
      10'd522: o_uop = op(U_SRA, 25, 16, 0, 12);
      10'd523: o_uop = op(U_SRA, 26, 17, 0, 12);
      10'd524: o_uop = op(U_ADD, 18, 18, 17, 0);
      10'd525: o_uop = op(U_ADD, 19, 19, 13, 0);
      10'd526: o_uop = op(U_SAT, 20, 20, 0, 16);
      10'd527: o_uop = op(U_SAT, 21, 21, 0, 16);
      10'd528: o_uop = op(U_SAT, 22, 22, 0, 16);
      10'd529: o_uop = op(U_SAT, 23, 23, 0, 16);
      10'd530: o_uop = op(U_SAT, 24, 24, 0, 16);
      10'd531: o_uop = op(U_SAT, 25, 25, 0, 16);
      10'd532: o_uop = op(U_SAT, 26, 26, 0, 16);
      10'd533: o_uop = op(U_SUB, 18, 18, 19, 0);
      10'd534: o_uop = op(U_OUT, 0, 20, 0, O_S_AMP0 + 0);
      10'd535: o_uop = op(U_OUT, 0, 21, 0, O_S_AMP0 + 1);
      10'd536: o_uop = op(U_OUT, 0, 22, 0, O_S_AMP0 + 2);
      10'd537: o_uop = op(U_OUT, 0, 23, 0, O_S_AMP0 + 3);
      10'd538: o_uop = op(U_OUT, 0, 24, 0, O_S_AMP0 + 4);
      10'd539: o_uop = op(U_OUT, 0, 25, 0, O_S_AMP0 + 5);
      10'd540: o_uop = op(U_OUT, 0, 26, 0, O_S_AMP0 + 6);
      10'd541: o_uop = op(U_SRA, 18, 18, 0, 12);
      10'd542: o_uop = op(U_SAT, 18, 18, 0, 16);
      10'd543: o_uop = op(U_OUT, 0, 18, 0, O_S_ASYM);
      10'd544: o_uop = op(U_EMIT, 0, 0, 0, E_STAT);
      10'd545: o_uop = op(U_END, 0, 0, 0, 0);
      default: o_uop = op(U_NOP, 0, 0, 0, 0);
    endcase
  end

endmodule
