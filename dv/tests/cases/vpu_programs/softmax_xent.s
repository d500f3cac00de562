; Softmax and the cross-entropy gradient (p - y) / rows over rows of N <= 32 FP32 values
; s0 logits, s1 probabilities, s2 N, s3 rows, s4 one-hot targets, s5 logit gradient,
; s6 1/rows as FP32 bits, s7 bias gradient (the gradient summed over the rows); rows 128 bytes apart
        VBCI    v15, 0x3FB8AA3B         ; log2(e)
        VBCS    v14, s6
        VBCI    v13, 0x80000000
        LOOP    s3, 14
        VLD     v0, s0, s2, 128
        VRMAX   v1, v0, s2
        VSUB    v2, v0, v1
        VMUL    v2, v2, v15
        VEXP2   v3, v2
        VRSUM   v4, v3, s2
        VRCP    v5, v4
        VMUL    v6, v3, v5
        VST     v6, s1, s2, 128
        VLD     v7, s4, s2, 128
        VSUB    v8, v6, v7
        VMUL    v8, v8, v14
        VST     v8, s5, s2, 128
        VADD    v13, v13, v8
        VST     v13, s7, s2, 0
        END
