module sid_dp_rom
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input sid_dp_pc_t pc_i,
    output sid_dp_instr_t instr_o
);

  // deadbeat registers, names on one line share a register
  localparam sid_dp_src_t D_IB = 7'd0, D_NEQ = 7'd0, D_W15 = 7'd0;
  localparam sid_dp_src_t D_IA = 7'd1, D_BD = 7'd1, D_C2 = 7'd1;
  localparam sid_dp_src_t D_IC = 7'd2, D_NED = 7'd2, D_C2VL = 7'd2;
  localparam sid_dp_src_t D_W = 7'd5, D_AQ = 7'd5, D_KRL = 7'd5;
  localparam sid_dp_src_t D_GD = 7'd6, D_XD = 7'd6, D_C2V = 7'd6;
  localparam sid_dp_src_t D_GQ = 7'd7, D_XQ = 7'd7, D_KL = 7'd7;
  localparam sid_dp_src_t D_TB = 7'd8, D_BQ = 7'd8, D_KR = 7'd8;
  localparam sid_dp_src_t D_TA = 7'd11, D_YD = 7'd11, D_K = 7'd11;
  localparam sid_dp_src_t D_SBC = 7'd12, D_YQ = 7'd12, D_MD = 7'd12;
  localparam sid_dp_src_t D_WTS = 7'd13, D_RT = 7'd13, D_MQ = 7'd13;
  localparam sid_dp_src_t D_WK = 7'd14, D_LV = 7'd14, D_UD = 7'd14;
  localparam sid_dp_src_t D_IBETA = 7'd16, D_VD = 7'd16;
  localparam sid_dp_src_t D_IALPHA = 7'd17, D_RINV = 7'd17, D_UQ = 7'd17;
  localparam sid_dp_src_t D_W2T = 7'd18, D_VQ = 7'd18;
  localparam sid_dp_src_t D_WQ = 7'd19, D_SQL = 7'd19;
  localparam sid_dp_src_t D_LQ = 7'd20, D_SQ = 7'd20;
  localparam sid_dp_src_t D_HQ = 7'd23, D_YA = 7'd23;
  localparam sid_dp_src_t D_HD = 7'd24, D_YB = 7'd24;
  localparam sid_dp_src_t D_LD = 7'd25, D_W15L = 7'd25;
  localparam sid_dp_src_t D_AD = 7'd26, D_C2L = 7'd26;
  localparam sid_dp_src_t D_DUQ = 7'd4, D_RQ = 7'd4;
  localparam sid_dp_src_t D_SLQ = 7'd9;
  localparam sid_dp_src_t D_DUD = 7'd10, D_RD = 7'd10;
  localparam sid_dp_src_t D_SLD = 7'd15;

  // hysteresis-reference registers
  localparam sid_dp_src_t H_IB = 7'd0, H_MA = 7'd0, H_SQ = 7'd0;
  localparam sid_dp_src_t H_IA = 7'd1, H_HD = 7'd1, H_TRA = 7'd1, H_YA = 7'd1;
  localparam sid_dp_src_t H_IC = 7'd2, H_LD = 7'd2, H_RINV = 7'd2;
  localparam sid_dp_src_t H_DB = 7'd5, H_HQ = 7'd5, H_UD = 7'd5;
  localparam sid_dp_src_t H_DC = 7'd6, H_LQ = 7'd6, H_YB = 7'd6;
  localparam sid_dp_src_t H_DA = 7'd7, H_WLQ = 7'd7, H_W15 = 7'd7;
  localparam sid_dp_src_t H_TB = 7'd8, H_W = 7'd8, H_C2 = 7'd8;
  localparam sid_dp_src_t H_TA = 7'd11, H_WLD = 7'd11, H_C2V = 7'd11;
  localparam sid_dp_src_t H_SBC = 7'd12, H_MB = 7'd12, H_TRB = 7'd12, H_KR = 7'd12;
  localparam sid_dp_src_t H_DBC = 7'd13, H_RT = 7'd13, H_LV = 7'd13;
  localparam sid_dp_src_t H_DDF = 7'd14, H_UQ = 7'd14;
  localparam sid_dp_src_t H_IBETA = 7'd16, H_K = 7'd16;
  localparam sid_dp_src_t H_MTA = 7'd17;
  localparam sid_dp_src_t H_IALPHA = 7'd18;
  localparam sid_dp_src_t H_RA = 7'd19;
  localparam sid_dp_src_t H_RB = 7'd20;
  localparam sid_dp_src_t H_YD = 7'd25;
  localparam sid_dp_src_t H_YQ = 7'd26;

  // preparation values held in the bank between chunks, by word, and a scratch temporary
  localparam sid_dp_src_t P_YT = 7'd0, P_Y1GD = 7'd0, P_YGD = 7'd0;
  localparam sid_dp_src_t P_XGD = 7'd1;
  localparam sid_dp_src_t P_Y1P = 7'd2;
  localparam sid_dp_src_t P_Y1T = 7'd3;
  localparam sid_dp_src_t P_T2T = 7'd4;
  localparam sid_dp_src_t P_YP = 7'd5;
  localparam sid_dp_src_t P_XGQ = 7'd6, P_RD = 7'd6;
  localparam sid_dp_src_t P_RQ = 7'd7;
  localparam sid_dp_src_t P_DGD = 7'd8, P_KA1D = 7'd8, P_KAD = 7'd8;
  localparam sid_dp_src_t P_DGQ = 7'd9, P_KA1Q = 7'd9;
  localparam sid_dp_src_t P_T2GQ = 7'd10, P_KBD = 7'd10;
  localparam sid_dp_src_t P_T1GQ = 7'd11, P_Y1GQ = 7'd11, P_KBQ = 7'd11;
  localparam sid_dp_src_t P_K2D = 7'd12, P_KPI = 7'd12;
  localparam sid_dp_src_t P_XT = 7'd13;
  localparam sid_dp_src_t P_T1T = 7'd14;
  localparam sid_dp_src_t P_K2Q = 7'd15;
  localparam sid_dp_src_t P_TEMP = 7'd18;
  localparam sid_dp_src_t P_PSI_RQ = 7'd19;
  localparam sid_dp_src_t P_SALIENCY = SRC_W'(COEF_OBS_SALIENCY);
  localparam sid_dp_src_t P_WTS = SRC_W'(COEF_OBS_WTS);

  always_comb begin
    instr_o = NOP;
    unique case (pc_i)
      // channels, speed, reference terms with the integrator dropped in a preload job
      9'd0: instr_o = mac(R_IB, SRC_SAMPLE1, B_PRM, SRC_W'(PRM_GAIN0 + 1), SRC_ZERO, SH_SAMPLE);
      9'd1: instr_o = mac(R_IA, SRC_SAMPLE0, B_PRM, SRC_W'(PRM_GAIN0 + 0), SRC_ZERO, SH_SAMPLE);
      9'd2: instr_o = mac(R_IC, SRC_SAMPLE2, B_PRM, SRC_W'(PRM_GAIN0 + 2), SRC_ZERO, SH_SAMPLE);
      9'd3: begin
        instr_o = mac(R_W, SRC_OMEGA, B_PRM, SRC_W'(PRM_WSCALE), SRC_ZERO, SH_OMEGA);
        instr_o.pred = PRED_FF;
      end
      9'd4: begin
        instr_o = mac(R_KREF_Q, SRC_IQ_REF, B_PRM, SRC_W'(PRM_KP_Q), SRC_INT_Q, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_CZERO;
      end
      9'd5: begin
        instr_o = mac(R_KREF_D, SRC_ID_REF, B_PRM, SRC_W'(PRM_KP_D), SRC_INT_D, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_CZERO;
      end

      // clarke, speed terms, dc link
      9'd6:  instr_o = mac(R_TB, R_IB, B_CONST, K_INV_SQRT3, SRC_ZERO, SH_WIDE);
      9'd7:  instr_o = mac(R_TA, R_IA, B_CONST, K_TWO_THIRDS, SRC_ZERO, SH_WIDE);
      9'd8:  instr_o = mac(R_SBC, R_IC, B_CONST, K_ONE, R_IB, SH_WIDE);
      9'd9:  instr_o = mac(R_WLQ, R_W, B_PRM, SRC_W'(PRM_LQ), SRC_ZERO, SH_WIDE);
      9'd10: instr_o = mac(R_KREF_Q, R_W, B_PRM, SRC_W'(PRM_PSI), R_KREF_Q, SH_WIDE);
      9'd11: instr_o = mac(R_WLD, R_W, B_PRM, SRC_W'(PRM_LD), SRC_ZERO, SH_WIDE);
      9'd12: instr_o = msub(R_IBETA, R_IC, B_CONST, K_INV_SQRT3, R_TB, SH_WIDE);
      9'd13: begin
        instr_o = mac(R_V, SRC_SAMPLE3, B_PRM, SRC_W'(PRM_GAIN0 + 3), SRC_ZERO, SH_SAMPLE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_VDC_MIN;
        instr_o.flag = FLAG_VDC;
      end
      9'd14: instr_o = msub(R_IALPHA, R_SBC, B_CONST, K_ONE_THIRD, R_TA, SH_WIDE);

      // park, upper and lower sine and cosine parts, reciprocal of the dc link
      9'd18: instr_o = mac(R_HD, R_IBETA, B_TRIG_HI, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      9'd19: instr_o = mac(R_LD, R_IBETA, B_TRIG_LO, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      9'd20: instr_o = mac(R_LQ, R_IBETA, B_TRIG_LO, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      9'd21: instr_o = mac(R_HQ, R_IBETA, B_TRIG_HI, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      9'd22: instr_o = msub(R_RT, R_V, B_RECIP, R_V, SRC_TWO, SH_WIDE);
      9'd23: instr_o = mac(R_LV, R_V, B_NORM, SRC_VLIMIT, SRC_ZERO, SH_WIDE);
      9'd24: instr_o = mac(R_HD, R_IALPHA, B_TRIG_HI, SRC_COS_PARK, R_HD, SH_WIDE);
      9'd25: instr_o = mac(R_LD, R_IALPHA, B_TRIG_LO, SRC_COS_PARK, R_LD, SH_WIDE);
      9'd26: instr_o = msub(R_LQ, R_IALPHA, B_TRIG_LO, SRC_SIN_PARK, R_LQ, SH_WIDE);
      9'd27: instr_o = msub(R_HQ, R_IALPHA, B_TRIG_HI, SRC_SIN_PARK, R_HQ, SH_WIDE);
      9'd28: instr_o = mac(R_R, R_RT, B_RECIP, R_V, SRC_ZERO, SH_WIDE);
      9'd31: instr_o = mac(R_ID, R_LD, B_CONST, K_ONE, R_HD, SH_WIDE);
      9'd33: instr_o = mac(R_IQ, R_LQ, B_CONST, K_ONE, R_HQ, SH_WIDE);

      // pi with cross-coupling feedforward
      9'd37: instr_o = msub(R_AD, R_ID, B_PRM, SRC_W'(PRM_KP_D), R_KREF_D, SH_WIDE);
      9'd38: instr_o = msub(R_ED, R_ID, B_CONST, K_ONE, SRC_ID_REF, SH_WIDE);
      9'd39: instr_o = msub(R_AQ, R_IQ, B_PRM, SRC_W'(PRM_KP_Q), R_KREF_Q, SH_WIDE);
      9'd40: instr_o = msub(R_EQ, R_IQ, B_CONST, K_ONE, SRC_IQ_REF, SH_WIDE);
      9'd43: begin
        instr_o = msub(R_VD, R_IQ, B_NORM, R_WLQ, R_AD, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      9'd44: instr_o = msub(R_QD, R_IQ, B_NORM, R_WLQ, R_AD, SH_WIDE);
      9'd45: begin
        instr_o = mac(R_VQ, R_ID, B_NORM, R_WLD, R_AQ, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      9'd46: instr_o = mac(R_QQ, R_ID, B_NORM, R_WLD, R_AQ, SH_WIDE);

      // magnitude, rotation to alpha and beta, integrator base and integral step
      9'd49: instr_o = mac(R_SQ, R_VD, B_NORM, R_VD, SRC_ZERO, SH_SQUARE);
      9'd50: instr_o = mac(R_YA, R_VD, B_NORM, SRC_COS_OUT, SRC_ZERO, SH_TRIG);
      9'd51: instr_o = mac(R_YB, R_VD, B_NORM, SRC_SIN_OUT, SRC_ZERO, SH_TRIG);
      9'd52: begin
        instr_o = msub(R_ITQ, R_QQ, B_CONST, K_ONE, SRC_INT_Q, SH_WIDE);
        instr_o.pred = PRED_IBASE;
        instr_o.alt = SRC_VLAST_Q;
      end
      9'd53: begin
        instr_o = msub(R_ITD, R_QD, B_CONST, K_ONE, SRC_INT_D, SH_WIDE);
        instr_o.pred = PRED_IBASE;
        instr_o.alt = SRC_VLAST_D;
      end
      9'd55: begin
        instr_o = mac(R_SQ, R_VQ, B_NORM, R_VQ, R_SQ, SH_SQUARE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_SQ_MIN;
      end
      9'd56: instr_o = msub(R_YA, R_VQ, B_NORM, SRC_SIN_OUT, R_YA, SH_TRIG);
      9'd57: instr_o = mac(R_YB, R_VQ, B_NORM, SRC_COS_OUT, R_YB, SH_TRIG);
      9'd58: begin
        instr_o = mac(R_ITQ, R_EQ, B_PRM, SRC_W'(PRM_KI_Q), R_ITQ, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      9'd59: begin
        instr_o = mac(R_ITD, R_ED, B_PRM, SRC_W'(PRM_KI_D), R_ITD, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end

      // circular limit, one newton-raphson step of the inverse square root
      9'd61: instr_o = msub(R_W15, R_SQ, B_RSQRT_SQ, R_SQ, SRC_THREE_HALVES, SH_HALF);
      9'd62: instr_o = mac(R_C2, SRC_VLIMIT, B_RSQRT, R_SQ, SRC_ZERO, SH_ROOT);
      9'd63: instr_o = mac(R_C2V, R_LV, B_RSQRT, R_SQ, SRC_ZERO, SH_ROOT);
      9'd68: begin
        instr_o = mac(R_KR, R_C2, B_NORM, R_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = R_R;
      end

      // last voltage moved to P before U changes
      9'd70: begin
        instr_o = mac(SRC_VPREV_D, SRC_VLAST_D, B_CONST, K_ONE, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_D;
      end
      9'd71: begin
        instr_o = mac(SRC_VPREV_Q, SRC_VLAST_Q, B_CONST, K_ONE, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_Q;
      end

      // state scale k, exactly one inside the circle so that back-calculation stays idle
      9'd69: begin
        instr_o = mac(R_K, R_C2V, B_NORM, R_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = SRC_ONE;
        instr_o.flag = FLAG_LIMIT;
      end

      // limited outputs, k / V applied to the rotated voltage, and the voltage differences
      9'd74: instr_o = mac(R_VA, R_YA, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      9'd75: instr_o = mac(R_VB, R_YB, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      9'd76: begin
        instr_o = mac(R_DD, R_VD, B_NORM, R_K, R_VD, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end
      9'd77: begin
        instr_o = mac(R_DQ, R_VQ, B_NORM, R_K, R_VQ, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end

      // last voltage, reported voltage and back-calculation
      9'd78: begin
        instr_o = mac(SRC_VLAST_D, R_VD, B_NORM, R_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      9'd79: begin
        instr_o = mac(SRC_VLAST_Q, R_VQ, B_NORM, R_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      9'd80: instr_o = mac(R_MLD, R_VD, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      9'd81: instr_o = control(CTL_EMIT);
      9'd82: instr_o = mac(R_MLQ, R_VQ, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      9'd83: begin
        instr_o = mac(SRC_INT_D, R_DD, B_PRM, SRC_W'(PRM_KB), R_ITD, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      9'd84: begin
        instr_o = mac(SRC_INT_Q, R_DQ, B_PRM, SRC_W'(PRM_KB), R_ITQ, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      9'd89: instr_o = control(CTL_REPORT);

      // deadbeat: the sample correction s (Ts/L) (U - P) added to the references, channels, speed,
      // clarke and the voltage terms that need no current, at 1/8 scale
      PC_DEADBEAT + 9'd0: instr_o = mac(D_IB, SRC_SAMPLE1, B_PRM, SRC_W'(PRM_GAIN0 + 1), SRC_ZERO, SH_SAMPLE);
      PC_DEADBEAT + 9'd1: instr_o = msub(D_DUQ, SRC_VPREV_Q, B_CONST, K_ONE, SRC_VLAST_Q, SH_WIDE);
      PC_DEADBEAT + 9'd2: instr_o = mac(D_SLQ, SRC_SHARE, B_COEF, SRC_W'(COEF_TS_LQ), SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd3: instr_o = mac(D_IA, SRC_SAMPLE0, B_PRM, SRC_W'(PRM_GAIN0 + 0), SRC_ZERO, SH_SAMPLE);
      PC_DEADBEAT + 9'd4: instr_o = mac(D_IC, SRC_SAMPLE2, B_PRM, SRC_W'(PRM_GAIN0 + 2), SRC_ZERO, SH_SAMPLE);
      PC_DEADBEAT + 9'd5: instr_o = msub(D_DUD, SRC_VPREV_D, B_CONST, K_ONE, SRC_VLAST_D, SH_WIDE);
      PC_DEADBEAT + 9'd6: instr_o = mac(D_TB, D_IB, B_CONST, K_INV_SQRT3, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd7: instr_o = mac(D_SLD, SRC_SHARE, B_COEF, SRC_W'(COEF_TS_LD), SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd8: instr_o = mac(D_RQ, D_DUQ, B_NORM, D_SLQ, SRC_IQ_REF, SH_WIDE);
      PC_DEADBEAT + 9'd9: instr_o = mac(D_W, SRC_OMEGA, B_PRM, SRC_W'(PRM_WSCALE), SRC_ZERO, SH_OMEGA);
      PC_DEADBEAT + 9'd10: instr_o = msub(D_GD, SRC_VLAST_D, B_CONST, K_ONE, SRC_ZERO, SH_DB);
      PC_DEADBEAT + 9'd11: instr_o = mac(D_TA, D_IA, B_CONST, K_TWO_THIRDS, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd12: instr_o = mac(D_SBC, D_IC, B_CONST, K_ONE, D_IB, SH_WIDE);
      PC_DEADBEAT + 9'd13: instr_o = msub(D_IBETA, D_IC, B_CONST, K_INV_SQRT3, D_TB, SH_WIDE);
      PC_DEADBEAT + 9'd14: instr_o = mac(D_RD, D_DUD, B_NORM, D_SLD, SRC_ID_REF, SH_WIDE);
      PC_DEADBEAT + 9'd15: instr_o = msub(D_GQ, SRC_VLAST_Q, B_CONST, K_ONE, SRC_ZERO, SH_DB);
      PC_DEADBEAT + 9'd16: instr_o = mac(D_WTS, D_W, B_PRM, SRC_W'(PRM_TS), SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd17: instr_o = mac(D_WK, D_W, B_CONST, K_ONE, SRC_ZERO, SH_GAIN + 8'sd1);
      PC_DEADBEAT + 9'd18: instr_o = mac(D_GD, SRC_VLAST_D, B_COEF, SRC_W'(COEF_RTS_LD), D_GD, SH_DB);
      PC_DEADBEAT + 9'd19: instr_o = msub(D_IALPHA, D_SBC, B_CONST, K_ONE_THIRD, D_TA, SH_WIDE);

      // park against the corrected references, so that the currents and their errors below are
      // corrected; speed products exact to 32 bits and the cross-coupling gain w (2 - R Ts/Ld - R Ts/Lq)
      // at 1/16
      PC_DEADBEAT + 9'd20: begin
        instr_o = mac(D_LQ, D_IBETA, B_TRIG_LO, SRC_COS_PARK, D_RQ, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end
      PC_DEADBEAT + 9'd21: instr_o = mac(D_HQ, D_IBETA, B_TRIG_HI, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd22: instr_o = mac(D_GQ, SRC_VLAST_Q, B_COEF, SRC_W'(COEF_RTS_LQ), D_GQ, SH_DB);
      PC_DEADBEAT + 9'd23: instr_o = mac(D_W2T, D_WTS, B_TRIG_HI, D_W, SRC_ZERO, SH_SPLIT);
      PC_DEADBEAT + 9'd24: instr_o = msub(D_WQ, D_W, B_COEF, SRC_W'(COEF_RTS_LQ), D_WK, SH_GAIN);
      PC_DEADBEAT + 9'd25: instr_o = mac(D_GD, SRC_ID_REF, B_COEF, SRC_W'(COEF_GD_LO), D_GD, SH_DB);
      PC_DEADBEAT + 9'd26: instr_o = mac(D_HD, D_IBETA, B_TRIG_HI, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd27: begin
        instr_o = mac(D_LD, D_IBETA, B_TRIG_LO, SRC_SIN_PARK, D_RD, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end
      PC_DEADBEAT + 9'd28: instr_o = msub(D_LQ, D_IALPHA, B_TRIG_LO, SRC_SIN_PARK, D_LQ, SH_WIDE);
      PC_DEADBEAT + 9'd29: instr_o = msub(D_HQ, D_IALPHA, B_TRIG_HI, SRC_SIN_PARK, D_HQ, SH_WIDE);
      PC_DEADBEAT + 9'd30: instr_o = mac(D_W2T, D_WTS, B_TRIG_LO, D_W, D_W2T, SH_SPLIT);
      PC_DEADBEAT + 9'd31: instr_o = msub(D_WK, D_W, B_COEF, SRC_W'(COEF_RTS_LD), D_WQ, SH_GAIN);
      PC_DEADBEAT + 9'd32: instr_o = mac(D_HD, D_IALPHA, B_TRIG_HI, SRC_COS_PARK, D_HD, SH_WIDE);
      PC_DEADBEAT + 9'd33: instr_o = mac(D_LD, D_IALPHA, B_TRIG_LO, SRC_COS_PARK, D_LD, SH_WIDE);
      PC_DEADBEAT + 9'd34: instr_o = msub(D_GD, SRC_VLAST_Q, B_NORM, D_WTS, D_GD, SH_DB);
      PC_DEADBEAT + 9'd35: instr_o = mac(D_GQ, SRC_IQ_REF, B_COEF, SRC_W'(COEF_GQ_LO), D_GQ, SH_DB);
      PC_DEADBEAT + 9'd36: instr_o = mac(D_NEQ, D_HQ, B_CONST, K_ONE, D_LQ, SH_WIDE);
      PC_DEADBEAT + 9'd37: instr_o = mac(D_AD, SRC_ONE, B_COEF, SRC_W'(COEF_KA_D), SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd38: instr_o = msub(D_BD, D_WK, B_PRM, SRC_W'(PRM_LQ), SRC_ZERO, SH_GAIN_DB);
      PC_DEADBEAT + 9'd39: instr_o = mac(D_NED, D_HD, B_CONST, K_ONE, D_LD, SH_WIDE);
      PC_DEADBEAT + 9'd40: instr_o = mac(D_GD, D_W2T, B_PRM, SRC_W'(PRM_PSI), D_GD, SH_DB);
      PC_DEADBEAT + 9'd41: instr_o = mac(D_GQ, SRC_VLAST_D, B_NORM, D_WTS, D_GQ, SH_DB);
      PC_DEADBEAT + 9'd42: instr_o = mac(R_IQ, D_NEQ, B_CONST, K_ONE, SRC_IQ_REF, SH_WIDE);
      PC_DEADBEAT + 9'd43: instr_o = mac(D_AD, D_W2T, B_PRM, SRC_W'(PRM_LD), D_AD, SH_WIDE);
      PC_DEADBEAT + 9'd44: instr_o = mac(D_AQ, SRC_ONE, B_COEF, SRC_W'(COEF_KA_Q), SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd45: instr_o = mac(R_ID, D_NED, B_CONST, K_ONE, SRC_ID_REF, SH_WIDE);
      PC_DEADBEAT + 9'd46: instr_o = mac(D_BQ, D_WK, B_PRM, SRC_W'(PRM_LD), SRC_ZERO, SH_GAIN_DB);
      PC_DEADBEAT + 9'd47: instr_o = mac(D_GQ, D_WQ, B_PRM, SRC_W'(PRM_PSI), D_GQ, SH_GAIN_DB);

      // deadbeat voltage in two sums per axis: the rounded gain on the exact difference and the
      // resistive terms, and the cross-coupling gain applied exactly in its upper and lower parts
      PC_DEADBEAT + 9'd48: instr_o = msub(D_XD, D_NED, B_COEF, SRC_W'(COEF_GD_HI), D_GD, SH_DB);
      PC_DEADBEAT + 9'd49: instr_o = mac(D_YD, R_IQ, B_TRIG_HI, D_BD, SRC_ZERO, SH_SPLIT);
      PC_DEADBEAT + 9'd50: begin
        instr_o = mac(R_V, SRC_SAMPLE3, B_PRM, SRC_W'(PRM_GAIN0 + 3), SRC_ZERO, SH_SAMPLE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_VDC_MIN;
        instr_o.flag = FLAG_VDC;
      end
      PC_DEADBEAT + 9'd51: instr_o = mac(D_AQ, D_W2T, B_PRM, SRC_W'(PRM_LQ), D_AQ, SH_WIDE);
      PC_DEADBEAT + 9'd52: instr_o = mac(D_YQ, R_ID, B_TRIG_HI, D_BQ, SRC_ZERO, SH_SPLIT);
      PC_DEADBEAT + 9'd53: instr_o = msub(D_XQ, D_NEQ, B_COEF, SRC_W'(COEF_GQ_HI), D_GQ, SH_DB);
      PC_DEADBEAT + 9'd54: instr_o = mac(D_XD, R_ID, B_NORM, D_AD, D_XD, SH_DB);
      PC_DEADBEAT + 9'd55: instr_o = mac(D_YD, R_IQ, B_TRIG_LO, D_BD, D_YD, SH_SPLIT);

      // reciprocal of the dc link, the voltage limit, and the last voltage moved to P before U changes
      PC_DEADBEAT + 9'd56: instr_o = msub(D_RT, R_V, B_RECIP, R_V, SRC_TWO, SH_WIDE);
      PC_DEADBEAT + 9'd57: instr_o = mac(D_LV, R_V, B_NORM, SRC_VLIMIT, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd58: instr_o = mac(D_YQ, R_ID, B_TRIG_LO, D_BQ, D_YQ, SH_SPLIT);
      PC_DEADBEAT + 9'd59: instr_o = mac(D_XQ, R_IQ, B_NORM, D_AQ, D_XQ, SH_DB);
      PC_DEADBEAT + 9'd60: begin
        instr_o = mac(SRC_VPREV_D, SRC_VLAST_D, B_CONST, K_ONE, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_D;
      end
      PC_DEADBEAT + 9'd61: instr_o = mac(D_VD, D_YD, B_CONST, K_ONE, D_XD, SH_WIDE);
      PC_DEADBEAT + 9'd62: instr_o = mac(D_RINV, D_RT, B_RECIP, R_V, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd63: begin
        instr_o = mac(SRC_VPREV_Q, SRC_VLAST_Q, B_CONST, K_ONE, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_Q;
      end
      PC_DEADBEAT + 9'd65: instr_o = mac(D_VQ, D_YQ, B_CONST, K_ONE, D_XQ, SH_WIDE);

      // magnitudes for a small and for a large voltage, exact rotation to alpha and beta, second
      // step of 1/V; the large magnitude is biased down by its rounding, so that it never wins the
      // limit below while the small one holds
      PC_DEADBEAT + 9'd67: begin
        instr_o = mac(D_SQL, D_VD, B_NORM, D_VD, SRC_SQ_MIN, SH_DB_SQUARE_LARGE);
        instr_o.neg_c = 1'b1;
      end
      PC_DEADBEAT + 9'd68: instr_o = msub(D_RT, R_V, B_NORM, D_RINV, SRC_TWO, SH_WIDE);
      PC_DEADBEAT + 9'd69: instr_o = mac(D_SQ, D_VD, B_NORM, D_VD, SRC_ZERO, SH_DB_SQUARE);
      PC_DEADBEAT + 9'd70: instr_o = mac(D_YA, D_VD, B_TRIG_HI, SRC_COS_OUT, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd71: instr_o = mac(D_YB, D_VD, B_TRIG_HI, SRC_SIN_OUT, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd73: begin
        instr_o = mac(D_SQL, D_VQ, B_NORM, D_VQ, D_SQL, SH_DB_SQUARE_LARGE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_SQ_MIN;
      end
      PC_DEADBEAT + 9'd74: instr_o = mac(D_RINV, D_RT, B_NORM, D_RINV, SRC_ZERO, SH_WIDE);
      PC_DEADBEAT + 9'd75: begin
        instr_o = mac(D_SQ, D_VQ, B_NORM, D_VQ, D_SQ, SH_DB_SQUARE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_SQ_MIN;
      end
      PC_DEADBEAT + 9'd76: instr_o = mac(D_YA, D_VD, B_TRIG_LO, SRC_COS_OUT, D_YA, SH_WIDE);
      PC_DEADBEAT + 9'd77: instr_o = mac(D_YB, D_VD, B_TRIG_LO, SRC_SIN_OUT, D_YB, SH_WIDE);

      // circular limit on both magnitudes, the smaller scale wins
      PC_DEADBEAT + 9'd79: instr_o = msub(D_W15L, D_SQL, B_RSQRT_SQ, D_SQL, SRC_THREE_HALVES, SH_HALF);
      PC_DEADBEAT + 9'd80: instr_o = mac(D_C2L, SRC_VLIMIT, B_RSQRT, D_SQL, SRC_ZERO, SH_DB_ROOT_LARGE);
      PC_DEADBEAT + 9'd81: instr_o = msub(D_W15, D_SQ, B_RSQRT_SQ, D_SQ, SRC_THREE_HALVES, SH_HALF);
      PC_DEADBEAT + 9'd82: instr_o = mac(D_C2, SRC_VLIMIT, B_RSQRT, D_SQ, SRC_ZERO, SH_ROOT);
      PC_DEADBEAT + 9'd83: instr_o = msub(D_YA, D_VQ, B_TRIG_HI, SRC_SIN_OUT, D_YA, SH_WIDE);
      PC_DEADBEAT + 9'd84: instr_o = mac(D_YB, D_VQ, B_TRIG_HI, SRC_COS_OUT, D_YB, SH_WIDE);
      PC_DEADBEAT + 9'd85: instr_o = mac(D_C2VL, D_LV, B_RSQRT, D_SQL, SRC_ZERO, SH_DB_ROOT_LARGE);
      PC_DEADBEAT + 9'd86: begin
        instr_o = mac(D_KRL, D_C2L, B_NORM, D_W15L, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = D_RINV;
      end
      PC_DEADBEAT + 9'd87: instr_o = mac(D_C2V, D_LV, B_RSQRT, D_SQ, SRC_ZERO, SH_ROOT);
      PC_DEADBEAT + 9'd89: instr_o = msub(D_YA, D_VQ, B_TRIG_LO, SRC_SIN_OUT, D_YA, SH_WIDE);
      PC_DEADBEAT + 9'd90: instr_o = mac(D_YB, D_VQ, B_TRIG_LO, SRC_COS_OUT, D_YB, SH_WIDE);
      PC_DEADBEAT + 9'd91: begin
        instr_o = mac(D_KL, D_C2VL, B_NORM, D_W15L, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = SRC_ONE;
        instr_o.flag = FLAG_LIMIT;
      end
      PC_DEADBEAT + 9'd92: begin
        instr_o = mac(D_KR, D_C2, B_NORM, D_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = D_KRL;
      end
      PC_DEADBEAT + 9'd97: begin
        instr_o = mac(D_K, D_C2V, B_NORM, D_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = D_KL;
        instr_o.flag = FLAG_LIMIT_MORE;
      end

      // outputs back to full scale; the reported and the last voltage take k / V and k in two exact
      // parts, because the next prediction repeats any error in U
      PC_DEADBEAT + 9'd98: instr_o = mac(R_VA, D_YA, B_NORM, D_KR, SRC_ZERO, SH_DB_UP);
      PC_DEADBEAT + 9'd99: instr_o = mac(R_VB, D_YB, B_NORM, D_KR, SRC_ZERO, SH_DB_UP);
      PC_DEADBEAT + 9'd100: instr_o = mac(D_MD, D_VD, B_TRIG_HI, D_KR, SRC_ZERO, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd101: instr_o = mac(D_MQ, D_VQ, B_TRIG_HI, D_KR, SRC_ZERO, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd103: instr_o = mac(D_UD, D_VD, B_TRIG_HI, D_K, SRC_ZERO, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd104: instr_o = mac(D_UQ, D_VQ, B_TRIG_HI, D_K, SRC_ZERO, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd105: instr_o = control(CTL_EMIT);
      PC_DEADBEAT + 9'd106: instr_o = mac(R_MLD, D_VD, B_TRIG_LO, D_KR, D_MD, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd107: instr_o = mac(R_MLQ, D_VQ, B_TRIG_LO, D_KR, D_MQ, SH_SPLIT_UP);
      PC_DEADBEAT + 9'd109: begin
        instr_o = mac(SRC_VLAST_D, D_VD, B_TRIG_LO, D_K, D_UD, SH_SPLIT_UP);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      PC_DEADBEAT + 9'd110: begin
        instr_o = mac(SRC_VLAST_Q, D_VQ, B_TRIG_LO, D_K, D_UQ, SH_SPLIT_UP);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      PC_DEADBEAT + 9'd115: instr_o = control(CTL_REPORT);

      // hysteresis reference: channels and measured duties, clarke
      PC_HYST + 9'd0: instr_o = mac(H_IB, SRC_SAMPLE1, B_PRM, SRC_W'(PRM_GAIN0 + 1), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd1: instr_o = mac(H_IA, SRC_SAMPLE0, B_PRM, SRC_W'(PRM_GAIN0 + 0), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd2: instr_o = mac(H_IC, SRC_SAMPLE2, B_PRM, SRC_W'(PRM_GAIN0 + 2), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd3: instr_o = mac(H_DB, SRC_ONTIME1, B_COEF, SRC_W'(COEF_INV_INTERVAL), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd4: instr_o = mac(H_DC, SRC_ONTIME2, B_COEF, SRC_W'(COEF_INV_INTERVAL), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd5: instr_o = mac(H_DA, SRC_ONTIME0, B_COEF, SRC_W'(COEF_INV_INTERVAL), SRC_ZERO, SH_SAMPLE);
      PC_HYST + 9'd6: instr_o = mac(H_TB, H_IB, B_CONST, K_INV_SQRT3, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd7: instr_o = mac(H_TA, H_IA, B_CONST, K_TWO_THIRDS, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd8: instr_o = mac(H_SBC, H_IC, B_CONST, K_ONE, H_IB, SH_WIDE);
      PC_HYST + 9'd10: instr_o = mac(H_DBC, H_DB, B_CONST, K_ONE, H_DC, SH_WIDE);
      PC_HYST + 9'd11: instr_o = msub(H_DDF, H_DC, B_CONST, K_ONE, H_DB, SH_WIDE);
      PC_HYST + 9'd12: instr_o = msub(H_IBETA, H_IC, B_CONST, K_INV_SQRT3, H_TB, SH_WIDE);
      PC_HYST + 9'd13: instr_o = mac(H_MTA, H_DA, B_CONST, K_TWO_THIRDS, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd14: instr_o = msub(H_IALPHA, H_SBC, B_CONST, K_ONE_THIRD, H_TA, SH_WIDE);

      // dc link, speed, measured voltage in alpha and beta
      PC_HYST + 9'd15: begin
        instr_o = mac(R_V, SRC_SAMPLE3, B_PRM, SRC_W'(PRM_GAIN0 + 3), SRC_ZERO, SH_SAMPLE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_VDC_MIN;
        instr_o.flag = FLAG_VDC;
      end
      PC_HYST + 9'd16: instr_o = mac(H_W, SRC_OMEGA, B_PRM, SRC_W'(PRM_WSCALE), SRC_ZERO, SH_OMEGA);
      PC_HYST + 9'd17: instr_o = mac(H_MB, H_DDF, B_CONST, K_INV_SQRT3, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd22: instr_o = msub(H_MA, H_DBC, B_CONST, K_ONE_THIRD, H_MTA, SH_WIDE);

      // park of the currents, upper and lower sine and cosine parts
      PC_HYST + 9'd18: instr_o = mac(H_HD, H_IBETA, B_TRIG_HI, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd19: instr_o = mac(H_LD, H_IBETA, B_TRIG_LO, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd20: instr_o = mac(H_LQ, H_IBETA, B_TRIG_LO, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd21: instr_o = mac(H_HQ, H_IBETA, B_TRIG_HI, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd23: instr_o = mac(H_WLQ, H_W, B_PRM, SRC_W'(PRM_LQ), SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd24: instr_o = mac(H_HD, H_IALPHA, B_TRIG_HI, SRC_COS_PARK, H_HD, SH_WIDE);
      PC_HYST + 9'd25: instr_o = mac(H_LD, H_IALPHA, B_TRIG_LO, SRC_COS_PARK, H_LD, SH_WIDE);
      PC_HYST + 9'd26: instr_o = msub(H_LQ, H_IALPHA, B_TRIG_LO, SRC_SIN_PARK, H_LQ, SH_WIDE);
      PC_HYST + 9'd27: instr_o = msub(H_HQ, H_IALPHA, B_TRIG_HI, SRC_SIN_PARK, H_HQ, SH_WIDE);
      PC_HYST + 9'd28: instr_o = mac(H_WLD, H_W, B_PRM, SRC_W'(PRM_LD), SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd29: instr_o = mac(H_UQ, H_W, B_PRM, SRC_W'(PRM_PSI), SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd30: instr_o = msub(H_RT, R_V, B_RECIP, R_V, SRC_TWO, SH_WIDE);
      PC_HYST + 9'd31: instr_o = mac(R_ID, H_LD, B_CONST, K_ONE, H_HD, SH_WIDE);
      PC_HYST + 9'd33: instr_o = mac(R_IQ, H_LQ, B_CONST, K_ONE, H_HQ, SH_WIDE);

      // reported voltage: park of the measured voltage
      PC_HYST + 9'd32: instr_o = mac(R_MLD, H_MB, B_NORM, SRC_SIN_PARK, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd34: instr_o = mac(R_MLQ, H_MB, B_NORM, SRC_COS_PARK, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd46: instr_o = mac(R_MLD, H_MA, B_NORM, SRC_COS_PARK, R_MLD, SH_TRIG);
      PC_HYST + 9'd47: instr_o = msub(R_MLQ, H_MA, B_NORM, SRC_SIN_PARK, R_MLQ, SH_TRIG);

      // references in alpha and beta, comparator counts
      PC_HYST + 9'd35: instr_o = mac(H_TRA, SRC_COS_OUT, B_NORM, SRC_ID_REF, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd41: instr_o = msub(H_RA, SRC_SIN_OUT, B_NORM, SRC_IQ_REF, H_TRA, SH_TRIG);
      PC_HYST + 9'd45: instr_o = mac(H_TRB, SRC_SIN_OUT, B_NORM, SRC_ID_REF, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd48: instr_o = mac(R_KA, H_RA, B_PRM, SRC_W'(PRM_HYST_SCALE), SRC_ZERO, SH_COUNTS);
      PC_HYST + 9'd51: instr_o = mac(H_RB, SRC_COS_OUT, B_NORM, SRC_IQ_REF, H_TRB, SH_TRIG);
      PC_HYST + 9'd58: instr_o = mac(R_KB, H_RB, B_PRM, SRC_W'(PRM_HYST_SCALE), SRC_ZERO, SH_COUNTS);

      // hold voltage, cross-coupling in exact parts
      PC_HYST + 9'd36: instr_o = mac(H_RINV, H_RT, B_RECIP, R_V, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd37: instr_o = mac(H_UD, R_ID, B_PRM, SRC_W'(PRM_R), SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd38: instr_o = mac(H_UQ, R_ID, B_TRIG_HI, H_WLD, H_UQ, SH_SPLIT);
      PC_HYST + 9'd39: instr_o = msub(H_YD, R_IQ, B_TRIG_HI, H_WLQ, SRC_ZERO, SH_SPLIT);
      PC_HYST + 9'd40: instr_o = mac(H_YQ, R_IQ, B_PRM, SRC_W'(PRM_R), SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd42: instr_o = mac(H_LV, R_V, B_NORM, SRC_VLIMIT, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd43: instr_o = msub(H_UD, R_IQ, B_TRIG_LO, H_WLQ, H_UD, SH_SPLIT);
      PC_HYST + 9'd44: instr_o = mac(H_UQ, R_ID, B_TRIG_LO, H_WLD, H_UQ, SH_SPLIT);
      PC_HYST + 9'd49: instr_o = mac(H_UD, H_YD, B_CONST, K_ONE, H_UD, SH_WIDE);
      PC_HYST + 9'd50: instr_o = mac(H_UQ, H_YQ, B_CONST, K_ONE, H_UQ, SH_WIDE);

      // measured voltage in per unit as P
      PC_HYST + 9'd53: begin
        instr_o = mac(SRC_VPREV_D, R_MLD, B_NORM, R_V, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_D;
      end
      PC_HYST + 9'd54: begin
        instr_o = mac(SRC_VPREV_Q, R_MLQ, B_NORM, R_V, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VPREV_Q;
      end

      // magnitude and rotation of the hold voltage
      PC_HYST + 9'd55: instr_o = mac(H_SQ, H_UD, B_NORM, H_UD, SRC_ZERO, SH_SQUARE);
      PC_HYST + 9'd56: instr_o = mac(H_YA, H_UD, B_NORM, SRC_COS_OUT, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd57: instr_o = mac(H_YB, H_UD, B_NORM, SRC_SIN_OUT, SRC_ZERO, SH_TRIG);
      PC_HYST + 9'd61: begin
        instr_o = mac(H_SQ, H_UQ, B_NORM, H_UQ, H_SQ, SH_SQUARE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_SQ_MIN;
      end
      PC_HYST + 9'd62: instr_o = msub(H_YA, H_UQ, B_NORM, SRC_SIN_OUT, H_YA, SH_TRIG);
      PC_HYST + 9'd63: instr_o = mac(H_YB, H_UQ, B_NORM, SRC_COS_OUT, H_YB, SH_TRIG);

      // circular limit, k / V and k as in the pi program
      PC_HYST + 9'd67: instr_o = msub(H_W15, H_SQ, B_RSQRT_SQ, H_SQ, SRC_THREE_HALVES, SH_HALF);
      PC_HYST + 9'd68: instr_o = mac(H_C2, SRC_VLIMIT, B_RSQRT, H_SQ, SRC_ZERO, SH_ROOT);
      PC_HYST + 9'd69: instr_o = mac(H_C2V, H_LV, B_RSQRT, H_SQ, SRC_ZERO, SH_ROOT);
      PC_HYST + 9'd74: begin
        instr_o = mac(H_KR, H_C2, B_NORM, H_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = H_RINV;
      end
      PC_HYST + 9'd75: begin
        instr_o = mac(H_K, H_C2V, B_NORM, H_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = SRC_ONE;
        instr_o.flag = FLAG_LIMIT;
      end

      // limited outputs and last voltage
      PC_HYST + 9'd80: instr_o = mac(R_VA, H_YA, B_NORM, H_KR, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd81: instr_o = mac(R_VB, H_YB, B_NORM, H_KR, SRC_ZERO, SH_WIDE);
      PC_HYST + 9'd82: begin
        instr_o = mac(SRC_VLAST_D, H_UD, B_NORM, H_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      PC_HYST + 9'd83: begin
        instr_o = mac(SRC_VLAST_Q, H_UQ, B_NORM, H_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      PC_HYST + 9'd87: instr_o = control(CTL_EMIT);
      PC_HYST + 9'd88: instr_o = control(CTL_REPORT);

      // preparation chunk 0: 16 Ts, first steps of 1/x_T and 1/x_P
      PC_PREPARE + 9'd0: instr_o = mac(P_XT, SRC_ONE, B_PRM, SRC_W'(PRM_TS), SRC_ZERO, SH_WIDE + 8'sd4);
      PC_PREPARE + 9'd1: instr_o = msub(P_TEMP, SRC_PERIOD, B_RECIP, SRC_PERIOD, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd6: instr_o = msub(P_T1T, P_XT, B_RECIP, P_XT, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd7: instr_o = mac(P_Y1P, P_TEMP, B_RECIP, SRC_PERIOD, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd13: instr_o = control(CTL_FINISH);

      // chunk 1
      PC_PREPARE + 9'd16: instr_o = mac(P_Y1T, P_T1T, B_RECIP, P_XT, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd17: instr_o = msub(P_TEMP, SRC_PERIOD, B_NORM, P_Y1P, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd22: instr_o = msub(P_T2T, P_XT, B_NORM, P_Y1T, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd23: instr_o = mac(P_YP, P_TEMP, B_NORM, P_Y1P, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd29: instr_o = control(CTL_FINISH);

      // chunk 2: 1/(16 Ts), x_d, x_q and the sample interval
      PC_PREPARE + 9'd32: instr_o = mac(P_YT, P_T2T, B_NORM, P_Y1T, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd33: instr_o = mac(P_TEMP, P_YP, B_NORM, SRC_MODE_FACTOR, SRC_ZERO, SH_WIDE - 8'sd3);
      PC_PREPARE + 9'd38: instr_o = mac(P_XGD, P_YT, B_PRM, SRC_W'(PRM_LD), SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd39: instr_o = mac(P_XGQ, P_YT, B_PRM, SRC_W'(PRM_LQ), SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd40: instr_o = make_coef(SRC_W'(COEF_INV_INTERVAL), P_TEMP, -8'sd9);
      PC_PREPARE + 9'd45: instr_o = control(CTL_FINISH);

      // chunk 3: rounded gains and their remainders, first steps of 1/x_d and 1/x_q
      PC_PREPARE + 9'd48: instr_o = make_coef(SRC_W'(COEF_GD_HI), P_XGD, 8'sd4);
      PC_PREPARE + 9'd49: instr_o = make_coef(SRC_W'(COEF_GQ_HI), P_XGQ, 8'sd4);
      PC_PREPARE + 9'd50: instr_o = msub(P_TEMP, P_XGD, B_RECIP, P_XGD, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd51: instr_o = msub(P_T1GQ, P_XGQ, B_RECIP, P_XGQ, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd52: instr_o = make_coef(SRC_W'(COEF_INV_TS), P_YT, 8'sd4);
      PC_PREPARE + 9'd54: instr_o = msub(P_DGD, SRC_ONE, B_COEF, SRC_W'(COEF_GD_HI), P_XGD, SH_WIDE - 8'sd4);
      PC_PREPARE + 9'd55: instr_o = msub(P_DGQ, SRC_ONE, B_COEF, SRC_W'(COEF_GQ_HI), P_XGQ, SH_WIDE - 8'sd4);
      PC_PREPARE + 9'd56: instr_o = mac(P_Y1GD, P_TEMP, B_RECIP, P_XGD, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd61: instr_o = control(CTL_FINISH);

      // chunk 4
      PC_PREPARE + 9'd64: instr_o = msub(P_TEMP, P_XGD, B_NORM, P_Y1GD, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd65: instr_o = mac(P_Y1GQ, P_T1GQ, B_RECIP, P_XGQ, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd66: instr_o = make_coef(SRC_W'(COEF_GD_LO), P_DGD, 8'sd4);
      PC_PREPARE + 9'd67: instr_o = make_coef(SRC_W'(COEF_GQ_LO), P_DGQ, 8'sd4);
      PC_PREPARE + 9'd68: instr_o = msub(P_KA1D, P_DGD, B_CONST, K_ONE, SRC_ZERO, SH_WIDE + 8'sd4 - SH_WORD);
      PC_PREPARE + 9'd69: instr_o = msub(P_KA1Q, P_DGQ, B_CONST, K_ONE, SRC_ZERO, SH_WIDE + 8'sd4 - SH_WORD);
      PC_PREPARE + 9'd70: instr_o = mac(P_YGD, P_TEMP, B_NORM, P_Y1GD, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd71: instr_o = msub(P_T2GQ, P_XGQ, B_NORM, P_Y1GQ, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd77: instr_o = control(CTL_FINISH);

      // chunk 5: 16 Ts/Ld, 16 Ts/Lq and the resistive terms
      PC_PREPARE + 9'd80: instr_o = mac(P_TEMP, P_T2GQ, B_NORM, P_Y1GQ, SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd81: instr_o = mac(P_RD, P_YGD, B_PRM, SRC_W'(PRM_R), SRC_ZERO, SH_WIDE - 8'sd4);
      PC_PREPARE + 9'd83: instr_o = make_coef(SRC_W'(COEF_TS_LD), P_YGD, -8'sd4);
      PC_PREPARE + 9'd86: instr_o = mac(P_RQ, P_TEMP, B_PRM, SRC_W'(PRM_R), SRC_ZERO, SH_WIDE - 8'sd4);
      PC_PREPARE + 9'd87: instr_o = msub(P_K2D, P_RD, B_CONST, K_ONE, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd88: instr_o = make_coef(SRC_W'(COEF_TS_LQ), P_TEMP, -8'sd4);
      PC_PREPARE + 9'd93: instr_o = control(CTL_FINISH);

      // chunk 6
      PC_PREPARE + 9'd96: instr_o = msub(P_TEMP, P_RQ, B_CONST, K_ONE, P_K2D, SH_WIDE);
      PC_PREPARE + 9'd97: instr_o = msub(P_K2Q, P_RQ, B_CONST, K_ONE, SRC_TWO, SH_WIDE);
      PC_PREPARE + 9'd98: instr_o = make_coef(SRC_W'(COEF_RTS_LD), P_RD, 8'sd0);
      PC_PREPARE + 9'd99: instr_o = make_coef(SRC_W'(COEF_RTS_LQ), P_RQ, 8'sd0);
      PC_PREPARE + 9'd100: instr_o = mac(P_KAD, P_K2D, B_PRM, SRC_W'(PRM_R), P_KA1D, SH_WIDE - SH_WORD);
      PC_PREPARE + 9'd102: instr_o = msub(P_KBD, P_TEMP, B_PRM, SRC_W'(PRM_LQ), SRC_ZERO, SH_WIDE - SH_WORD);
      PC_PREPARE + 9'd103: instr_o = mac(P_KBQ, P_TEMP, B_PRM, SRC_W'(PRM_LD), SRC_ZERO, SH_WIDE - SH_WORD);
      PC_PREPARE + 9'd104: instr_o = mac(P_KPI, P_K2Q, B_PRM, SRC_W'(PRM_PSI), SRC_ZERO, SH_WIDE - SH_WORD);
      PC_PREPARE + 9'd109: instr_o = control(CTL_FINISH);

      // chunk 7: last words in place, from values held at 1/8
      PC_PREPARE + 9'd112: instr_o = mac(P_TEMP, P_K2Q, B_PRM, SRC_W'(PRM_R), P_KA1Q, SH_WIDE - SH_WORD);
      PC_PREPARE + 9'd113: begin
        instr_o = mac(P_PSI_RQ, SRC_ONE, B_PRM, SRC_W'(PRM_PSI), P_KPI, SH_WIDE - SH_WORD + 8'sd1);
        instr_o.neg_c = 1'b1;
      end
      PC_PREPARE + 9'd114: instr_o = make_coef(SRC_W'(COEF_KA_D), P_KAD, SH_WORD);
      PC_PREPARE + 9'd115: instr_o = make_coef(SRC_W'(COEF_KB_D), P_KBD, SH_WORD);
      PC_PREPARE + 9'd116: instr_o = make_coef(SRC_W'(COEF_KB_Q), P_KBQ, SH_WORD);
      PC_PREPARE + 9'd117: instr_o = make_coef(SRC_W'(COEF_KPSI), P_KPI, SH_WORD);
      PC_PREPARE + 9'd118: instr_o = make_coef(SRC_W'(COEF_KA_Q), P_TEMP, SH_WORD);
      PC_PREPARE + 9'd119: instr_o = make_coef(SRC_W'(COEF_PSI_RTS_LQ), P_PSI_RQ, SH_WORD);
      PC_PREPARE + 9'd125: instr_o = control(CTL_FINISH);

      // observer words, held in place between chunks: Ts and 8 Ts in chunk 0, W Ts / 2^17 from
      // 8 Ts, Ts - Lq (16 Ts / Ld) / 16 while word 0 still holds 16 Ts / Ld in chunk 5
      PC_PREPARE + 9'd2: instr_o = mac(P_WTS, SRC_ONE, B_PRM, SRC_W'(PRM_TS), SRC_ZERO, SH_WIDE + 8'sd3);
      PC_PREPARE + 9'd3: instr_o = mac(P_SALIENCY, SRC_ONE, B_PRM, SRC_W'(PRM_TS), SRC_ZERO, SH_WIDE);
      PC_PREPARE + 9'd8: instr_o = mac(P_WTS, P_WTS, B_PRM, SRC_W'(PRM_WSCALE), SRC_ZERO, SH_WIDE - 8'sd20);
      PC_PREPARE + 9'd18: instr_o = make_coef(P_WTS, P_WTS, 8'sd17);
      PC_PREPARE + 9'd82: instr_o = msub(P_SALIENCY, P_YGD, B_PRM, SRC_W'(PRM_LQ), P_SALIENCY, SH_WIDE - 8'sd4);
      PC_PREPARE + 9'd101: instr_o = make_coef(P_SALIENCY, P_SALIENCY, 8'sd0);

      // chunk numbers past the program
      PC_PREPARE_SPARE + 9'd13: instr_o = control(CTL_FINISH);

      default: instr_o = NOP;
    endcase
  end

endmodule
