; LayerNorm over rows of N <= 32 FP32 values
; s0 source, s1 destination, s2 N, s3 rows, rows 128 bytes apart
; s4 gamma, s5 beta, s6 1/N and s7 epsilon as FP32 bits
        VBCS    v14, s6
        VBCS    v13, s7
        VLD     v11, s4, s2, 0
        VLD     v12, s5, s2, 0
        LOOP    s3, 11
        VLD     v0, s0, s2, 128
        VRSUM   v1, v0, s2
        VMUL    v1, v1, v14             ; mean
        VSUB    v2, v0, v1
        VMUL    v3, v2, v2
        VRSUM   v4, v3, s2              ; lanes from N upward are masked here
        VFMA    v4, v4, v14, v13        ; variance plus epsilon
        VRSQRT  v5, v4
        VMUL    v6, v2, v5
        VFMA    v7, v6, v11, v12
        VST     v7, s1, s2, 128
        END
