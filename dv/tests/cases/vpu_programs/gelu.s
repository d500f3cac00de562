; GELU in the sigmoid form x * sigmoid(1.702 x), and its derivative for the backward pass
; s0 source, s1 GELU output, s2 derivative output, s3 vectors, all FP32
        VBCI    v15, 0xC01D265F         ; -1.702 log2(e)
        VBCI    v14, 1.702
        VBCI    v13, 1.0
        SLI     s4, 32
        LOOP    s3, 12
        VLD     v0, s0, s4, 128
        VMUL    v1, v0, v15
        VEXP2   v1, v1                  ; +inf for very negative x, so the sigmoid is +0
        VADD    v1, v1, v13
        VRCP    v2, v1                  ; s = sigmoid(1.702 x)
        VMUL    v3, v0, v2
        VST     v3, s1, s4, 128
        VSUB    v4, v13, v2
        VMUL    v5, v0, v14
        VMUL    v5, v5, v4
        VFMA    v6, v5, v2, v2          ; s + 1.702 x s (1 - s)
        VST     v6, s2, s4, 128
        END
