; Softmax over rows of N <= 32 FP32 values
; s0 source, s1 destination, s2 N, s3 rows, rows 128 bytes apart
        VBCI    v15, 0x3FB8AA3B         ; log2(e)
        LOOP    s3, 9
        VLD     v0, s0, s2, 128         ; lanes from N upward read as zero
        VRMAX   v1, v0, s2
        VSUB    v2, v0, v1
        VMUL    v2, v2, v15
        VEXP2   v3, v2
        VRSUM   v4, v3, s2
        VRCP    v5, v4
        VMUL    v6, v3, v5
        VST     v6, s1, s2, 128         ; only the first N lanes are written
        END
