// Step tables of the multi-step instructions: exp2, 1/x, 1/sqrt(x) and the two reductions
module czn_vpu_seq
  import czn_vpu_pkg::*;
(
    input  seq_op_e    op,
    input  logic [3:0] step,
    output logic [3:0] steps,
    output seq_step_t  plan
);

  function automatic seq_step_t fma_step(source_e a, logic a_negate, source_e b, source_e c,
                                         step_scale_e scale, dest_e dest);
    seq_step_t value;
    value = '0;
    value.kind = KIND_FMA;
    value.a = a;
    value.a_negate = a_negate;
    value.b = b;
    value.c = c;
    value.scale = scale;
    value.dest = dest;
    return value;
  endfunction

  always_comb begin
    plan  = '0;
    steps = 4'd1;
    case (op)
      SEQ_RCP: begin
        steps = 4'd4;
        case (step)
          4'd0:
          plan = fma_step(SRC_ARGUMENT, 1'b1, SRC_TEMP0, SRC_ONE, STEP_SCALE_NONE, DEST_TEMP1);
          4'd1: plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_TEMP0, STEP_SCALE_NONE, DEST_TEMP0);
          4'd2:
          plan = fma_step(SRC_ARGUMENT, 1'b1, SRC_TEMP0, SRC_ONE, STEP_SCALE_NONE, DEST_TEMP1);
          default:
          plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_TEMP0, STEP_SCALE_LANE, DEST_VREG);
        endcase
      end

      SEQ_RSQRT: begin
        steps = 4'd6;
        case (step)
          4'd0, 4'd3:
          plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP0, SRC_NEG_ZERO, STEP_SCALE_NONE, DEST_TEMP1);
          4'd1, 4'd4:
          plan = fma_step(SRC_ARGUMENT, 1'b1, SRC_TEMP1, SRC_ONE, STEP_SCALE_HALF, DEST_TEMP1);
          4'd2: plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_TEMP0, STEP_SCALE_NONE, DEST_TEMP0);
          default:
          plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_TEMP0, STEP_SCALE_LANE, DEST_VREG);
        endcase
      end

      SEQ_EXP2: begin
        steps = 4'd9;
        case (step)
          4'd0: begin
            plan = fma_step(SRC_ARGUMENT, 1'b0, SRC_ONE, SRC_SHIFTER, STEP_SCALE_NONE, DEST_TEMP0);
            plan.capture_scale = 1'b1;
          end
          4'd1:
          plan = fma_step(SRC_TEMP0, 1'b0, SRC_ONE, SRC_NEG_SHIFTER, STEP_SCALE_NONE, DEST_TEMP1);
          4'd2:
          plan = fma_step(SRC_TEMP1, 1'b1, SRC_ONE, SRC_ARGUMENT, STEP_SCALE_NONE, DEST_TEMP1);
          4'd3: begin
            plan =
                fma_step(SRC_COEFF_FIRST, 1'b0, SRC_TEMP1, SRC_COEFF, STEP_SCALE_NONE, DEST_TEMP0);
            plan.coeff = 3'd1;
          end
          4'd4, 4'd5, 4'd6, 4'd7: begin
            plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_COEFF, STEP_SCALE_NONE, DEST_TEMP0);
            plan.coeff = 3'(step - 4'd2);
          end
          default: plan = fma_step(SRC_TEMP0, 1'b0, SRC_TEMP1, SRC_ONE, STEP_SCALE_LANE, DEST_VREG);
        endcase
      end

      SEQ_RSUM, SEQ_RMAX: begin
        steps = 4'd6;
        if (step == 4'd5) begin
          plan.kind = KIND_MOVE;
          plan.a = SRC_TEMP0_FIRST;
          plan.dest = DEST_VREG;
        end else begin
          plan = fma_step(SRC_TEMP0, 1'b0, SRC_ONE, SRC_TEMP0_SHIFTED, STEP_SCALE_NONE, DEST_TEMP0);
          if (op == SEQ_RMAX) begin
            plan.kind = KIND_MAX;
            plan.b = SRC_TEMP0_SHIFTED;
          end
          plan.shift_log = 3'(3'd4 - step[2:0]);
        end
      end

      default: begin
        plan = '0;
      end
    endcase
  end

endmodule
