; Adam update of FP32 master weights with bias-corrected step size and epsilon
; s0 weights, s1 gradients, s2 vectors, s3 bytes from the weights to m and from m to v,
; s4 negated step size, s5 epsilon, s6 beta1, s7 beta2, all constants as FP32 bits
        VBCI    v15, 1.0
        VBCS    v14, s6
        VBCS    v13, s7
        VSUB    v12, v15, v14           ; 1 - beta1
        VSUB    v11, v15, v13           ; 1 - beta2
        VBCS    v10, s4
        VBCS    v9, s5
        VBCI    v8, 0
        SADD    s8, s0, s3              ; m
        SADD    s9, s8, s3              ; v
        SLI     s10, 32
        LOOP    s2, 20
        VLD     v0, s1, s10, 128
        VLD     v1, s8, s10, 0
        VLD     v2, s9, s10, 0
        VMUL    v1, v1, v14
        VFMA    v1, v0, v12, v1         ; m = beta1 m + (1 - beta1) g
        VMUL    v3, v0, v0
        VMUL    v2, v2, v13
        VFMA    v2, v3, v11, v2         ; v = beta2 v + (1 - beta2) g g
        VST     v1, s8, s10, 128
        VST     v2, s9, s10, 128
        VRSQRT  v4, v2
        VMUL    v4, v4, v2              ; sqrt(v), NaN where v is zero
        VCMPEQ  v5, v2, v8
        VSEL    v4, v8, v4, v5
        VADD    v4, v4, v9
        VRCP    v4, v4
        VMUL    v4, v4, v1
        VLD     v6, s0, s10, 0
        VFMA    v6, v4, v10, v6         ; w = w - step m / (sqrt(v) + epsilon)
        VST     v6, s0, s10, 128
        END
