; LayerNorm over rows of N FP32 values, each row in ceil(N / 32) consecutive vectors
; s0 source, s1 destination, s2 N, s3 rows, s4 gamma, s5 beta, s6 1/N and s7 epsilon as FP32 bits
        SADDI   s8, s2, 31
        SSHRI   s8, s8, 5               ; vectors a row
        SSHLI   s9, s8, 7               ; row stride in bytes
        VBCS    v14, s6
        VBCS    v13, s7
        LOOP    s3, 35

        ; mean
        SADDI   s10, s0, 0
        SADDI   s11, s2, 0
        VBCI    v1, 0x80000000
        LOOP    s8, 4
        VLD     v0, s10, s11, 128       ; lanes from the count upward read as zero
        VRSUM   v2, v0, s11
        VADD    v1, v1, v2
        SADDI   s11, s11, -32
        VMUL    v1, v1, v14

        ; variance plus epsilon
        SADDI   s10, s0, 0
        SADDI   s11, s2, 0
        VBCI    v3, 0x80000000
        LOOP    s8, 6
        VLD     v0, s10, s11, 128
        VSUB    v2, v0, v1
        VMUL    v2, v2, v2
        VRSUM   v2, v2, s11             ; lanes from the count upward are masked here
        VADD    v3, v3, v2
        SADDI   s11, s11, -32
        VFMA    v3, v3, v14, v13
        VRSQRT  v4, v3

        ; normalize, scale and shift
        SADDI   s10, s0, 0
        SADDI   s11, s2, 0
        SADDI   s12, s4, 0
        SADDI   s13, s5, 0
        LOOP    s8, 8
        VLD     v0, s10, s11, 128
        VLD     v5, s12, s11, 128
        VLD     v6, s13, s11, 128
        VSUB    v2, v0, v1
        VMUL    v2, v2, v4
        VFMA    v2, v2, v5, v6
        VST     v2, s1, s11, 128        ; only the first N lanes are written
        SADDI   s11, s11, -32
        SADD    s0, s0, s9
        END
