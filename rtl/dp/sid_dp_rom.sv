module sid_dp_rom
  import sid_pkg::*;
  import sid_dp_pkg::*;
(
    input sid_dp_pc_t pc_i,
    output sid_dp_instr_t instr_o
);

  always_comb begin
    instr_o = NOP;
    unique case (pc_i)
      // channels, speed, reference terms with the integrator dropped in a preload job
      8'd0: instr_o = mac(R_IB, SRC_SAMPLE1, B_PRM, 6'(PRM_GAIN0 + 1), SRC_ZERO, SH_SAMPLE);
      8'd1: instr_o = mac(R_IA, SRC_SAMPLE0, B_PRM, 6'(PRM_GAIN0 + 0), SRC_ZERO, SH_SAMPLE);
      8'd2: instr_o = mac(R_IC, SRC_SAMPLE2, B_PRM, 6'(PRM_GAIN0 + 2), SRC_ZERO, SH_SAMPLE);
      8'd3: begin
        instr_o = mac(R_W, SRC_OMEGA, B_PRM, 6'(PRM_WSCALE), SRC_ZERO, SH_OMEGA);
        instr_o.pred = PRED_FF;
      end
      8'd4: begin
        instr_o = mac(R_KREF_Q, SRC_IQ_REF, B_PRM, 6'(PRM_KP_Q), SRC_INT_Q, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_CZERO;
      end
      8'd5: begin
        instr_o = mac(R_KREF_D, SRC_ID_REF, B_PRM, 6'(PRM_KP_D), SRC_INT_D, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_CZERO;
      end

      // clarke, speed terms, dc link
      8'd6:  instr_o = mac(R_TB, R_IB, B_CONST, K_INV_SQRT3, SRC_ZERO, SH_WIDE);
      8'd7:  instr_o = mac(R_TA, R_IA, B_CONST, K_TWO_THIRDS, SRC_ZERO, SH_WIDE);
      8'd8:  instr_o = mac(R_SBC, R_IC, B_CONST, K_ONE, R_IB, SH_WIDE);
      8'd9:  instr_o = mac(R_WLQ, R_W, B_PRM, 6'(PRM_LQ), SRC_ZERO, SH_WIDE);
      8'd10: instr_o = mac(R_KREF_Q, R_W, B_PRM, 6'(PRM_PSI), R_KREF_Q, SH_WIDE);
      8'd11: instr_o = mac(R_WLD, R_W, B_PRM, 6'(PRM_LD), SRC_ZERO, SH_WIDE);
      8'd12: instr_o = msub(R_IBETA, R_IC, B_CONST, K_INV_SQRT3, R_TB, SH_WIDE);
      8'd13: begin
        instr_o = mac(R_V, SRC_SAMPLE3, B_PRM, 6'(PRM_GAIN0 + 3), SRC_ZERO, SH_SAMPLE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_VDC_MIN;
        instr_o.flag = FLAG_VDC;
      end
      8'd14: instr_o = msub(R_IALPHA, R_SBC, B_CONST, K_ONE_THIRD, R_TA, SH_WIDE);

      // park, upper and lower sine and cosine parts, reciprocal of the dc link
      8'd18: instr_o = mac(R_HD, R_IBETA, B_TRIG_HI, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      8'd19: instr_o = mac(R_LD, R_IBETA, B_TRIG_LO, SRC_SIN_PARK, SRC_ZERO, SH_WIDE);
      8'd20: instr_o = mac(R_LQ, R_IBETA, B_TRIG_LO, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      8'd21: instr_o = mac(R_HQ, R_IBETA, B_TRIG_HI, SRC_COS_PARK, SRC_ZERO, SH_WIDE);
      8'd22: instr_o = msub(R_RT, R_V, B_RECIP, R_V, SRC_TWO, SH_WIDE);
      8'd23: instr_o = mac(R_LV, R_V, B_NORM, SRC_VLIMIT, SRC_ZERO, SH_WIDE);
      8'd24: instr_o = mac(R_HD, R_IALPHA, B_TRIG_HI, SRC_COS_PARK, R_HD, SH_WIDE);
      8'd25: instr_o = mac(R_LD, R_IALPHA, B_TRIG_LO, SRC_COS_PARK, R_LD, SH_WIDE);
      8'd26: instr_o = msub(R_LQ, R_IALPHA, B_TRIG_LO, SRC_SIN_PARK, R_LQ, SH_WIDE);
      8'd27: instr_o = msub(R_HQ, R_IALPHA, B_TRIG_HI, SRC_SIN_PARK, R_HQ, SH_WIDE);
      8'd28: instr_o = mac(R_R, R_RT, B_RECIP, R_V, SRC_ZERO, SH_WIDE);
      8'd31: instr_o = mac(R_ID, R_LD, B_CONST, K_ONE, R_HD, SH_WIDE);
      8'd33: instr_o = mac(R_IQ, R_LQ, B_CONST, K_ONE, R_HQ, SH_WIDE);

      // pi with cross-coupling feedforward
      8'd37: instr_o = msub(R_AD, R_ID, B_PRM, 6'(PRM_KP_D), R_KREF_D, SH_WIDE);
      8'd38: instr_o = msub(R_ED, R_ID, B_CONST, K_ONE, SRC_ID_REF, SH_WIDE);
      8'd39: instr_o = msub(R_AQ, R_IQ, B_PRM, 6'(PRM_KP_Q), R_KREF_Q, SH_WIDE);
      8'd40: instr_o = msub(R_EQ, R_IQ, B_CONST, K_ONE, SRC_IQ_REF, SH_WIDE);
      8'd43: begin
        instr_o = msub(R_VD, R_IQ, B_NORM, R_WLQ, R_AD, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      8'd44: instr_o = msub(R_QD, R_IQ, B_NORM, R_WLQ, R_AD, SH_WIDE);
      8'd45: begin
        instr_o = mac(R_VQ, R_ID, B_NORM, R_WLD, R_AQ, SH_WIDE);
        instr_o.pred = PRED_PRELOAD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      8'd46: instr_o = mac(R_QQ, R_ID, B_NORM, R_WLD, R_AQ, SH_WIDE);

      // magnitude, rotation to alpha and beta, integrator base and integral step
      8'd49: instr_o = mac(R_SQ, R_VD, B_NORM, R_VD, SRC_ZERO, SH_SQUARE);
      8'd50: instr_o = mac(R_YA, R_VD, B_NORM, SRC_COS_OUT, SRC_ZERO, SH_TRIG);
      8'd51: instr_o = mac(R_YB, R_VD, B_NORM, SRC_SIN_OUT, SRC_ZERO, SH_TRIG);
      8'd52: begin
        instr_o = msub(R_ITQ, R_QQ, B_CONST, K_ONE, SRC_INT_Q, SH_WIDE);
        instr_o.pred = PRED_IBASE;
        instr_o.alt = SRC_VLAST_Q;
      end
      8'd53: begin
        instr_o = msub(R_ITD, R_QD, B_CONST, K_ONE, SRC_INT_D, SH_WIDE);
        instr_o.pred = PRED_IBASE;
        instr_o.alt = SRC_VLAST_D;
      end
      8'd55: begin
        instr_o = mac(R_SQ, R_VQ, B_NORM, R_VQ, R_SQ, SH_SQUARE);
        instr_o.limit = LIMIT_MAX;
        instr_o.d = SRC_SQ_MIN;
      end
      8'd56: instr_o = msub(R_YA, R_VQ, B_NORM, SRC_SIN_OUT, R_YA, SH_TRIG);
      8'd57: instr_o = mac(R_YB, R_VQ, B_NORM, SRC_COS_OUT, R_YB, SH_TRIG);
      8'd58: begin
        instr_o = mac(R_ITQ, R_EQ, B_PRM, 6'(PRM_KI_Q), R_ITQ, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      8'd59: begin
        instr_o = mac(R_ITD, R_ED, B_PRM, 6'(PRM_KI_D), R_ITD, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end

      // circular limit, one newton-raphson step of the inverse square root
      8'd61: instr_o = msub(R_W15, R_SQ, B_RSQRT_SQ, R_SQ, SRC_THREE_HALVES, SH_HALF);
      8'd62: instr_o = mac(R_C2, SRC_VLIMIT, B_RSQRT, R_SQ, SRC_ZERO, SH_ROOT);
      8'd63: instr_o = mac(R_C2V, R_LV, B_RSQRT, R_SQ, SRC_ZERO, SH_ROOT);
      8'd68: begin
        instr_o = mac(R_KR, R_C2, B_NORM, R_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = R_R;
      end

      // state scale k, exactly one inside the circle so that back-calculation stays idle
      8'd69: begin
        instr_o = mac(R_K, R_C2V, B_NORM, R_W15, SRC_ZERO, SH_WIDE);
        instr_o.limit = LIMIT_MIN;
        instr_o.d = SRC_ONE;
        instr_o.flag = FLAG_LIMIT;
      end

      // limited outputs, k / V applied to the rotated voltage, and the voltage differences
      8'd74: instr_o = mac(R_VA, R_YA, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      8'd75: instr_o = mac(R_VB, R_YB, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      8'd76: begin
        instr_o = mac(R_DD, R_VD, B_NORM, R_K, R_VD, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end
      8'd77: begin
        instr_o = mac(R_DQ, R_VQ, B_NORM, R_K, R_VQ, SH_WIDE);
        instr_o.neg_c = 1'b1;
      end

      // last voltage, reported voltage and back-calculation
      8'd78: begin
        instr_o = mac(SRC_VLAST_D, R_VD, B_NORM, R_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_D;
      end
      8'd79: begin
        instr_o = mac(SRC_VLAST_Q, R_VQ, B_NORM, R_K, SRC_ZERO, SH_WIDE);
        instr_o.pred = PRED_HOLD_ALT;
        instr_o.alt = SRC_VLAST_Q;
      end
      8'd80: instr_o = mac(R_MLD, R_VD, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      8'd81: instr_o = control(CTL_EMIT);
      8'd82: instr_o = mac(R_MLQ, R_VQ, B_NORM, R_KR, SRC_ZERO, SH_WIDE);
      8'd83: begin
        instr_o = mac(SRC_INT_D, R_DD, B_PRM, 6'(PRM_KB), R_ITD, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      8'd84: begin
        instr_o = mac(SRC_INT_Q, R_DQ, B_PRM, 6'(PRM_KB), R_ITQ, SH_WIDE);
        instr_o.pred = PRED_HOLD_KILL;
      end
      8'd89: instr_o = control(CTL_REPORT);

      // deadbeat and hysteresis reference, not yet built
      PC_DEADBEAT + 8'd1: instr_o = control(CTL_FINISH);
      PC_HYST + 8'd1: instr_o = control(CTL_FINISH);

      // preparation, no coefficient needs a division under pi
      PC_PREPARE + 8'd1: instr_o = control(CTL_FINISH);

      default: instr_o = NOP;
    endcase
  end

endmodule
