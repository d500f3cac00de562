; Gradient through GELU and the bias gradient, on rows of N FP32 values (N a multiple of 32)
; s0 output gradient, s1 GELU derivative, s2 input gradient, s3 rows, s4 N, s5 bias gradient
        SSHRI   s8, s4, 5               ; vectors a row
        SSHLI   s9, s8, 7               ; row stride in bytes
        SLI     s7, 32
        LOOP    s8, 17

        ; one column of vectors, summed over the rows
        SADDI   s10, s0, 0
        SADDI   s11, s1, 0
        SADDI   s12, s2, 0
        VBCI    v3, 0x80000000
        LOOP    s3, 8
        VLD     v0, s10, s7, 0
        VLD     v1, s11, s7, 0
        VMUL    v2, v0, v1
        VST     v2, s12, s7, 0
        VADD    v3, v3, v2
        SADD    s10, s10, s9
        SADD    s11, s11, s9
        SADD    s12, s12, s9
        VST     v3, s5, s7, 128
        SADDI   s0, s0, 128
        SADDI   s1, s1, 128
        SADDI   s2, s2, 128
        END
