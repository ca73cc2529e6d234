; Constraint assembly program for one warp problem

; Configuration
.reg LT     r0
.reg LPT    r1
.reg LSAL   r2
.reg LE1    r3
.reg LEH    r4
.reg LA     r5
.reg NPTS   r6
.reg NVERT  r7
.reg ZERO   r8
.reg ONE    r9
.reg TWO    r10
.reg SEED   r11
.reg RING   r12

; Derived weights and loop state
.reg LD     r13
.reg CAT    r14
.reg LE     r15
.reg X      r16
.reg CNT    r17
.reg T      r18
.reg FOUR   r19

; Vertex header
.reg WS1    r20
.reg WSH    r21
.reg WE     r22
.reg GK     r23

; Match records, even and odd slots
.reg EA0    r24
.reg EA1    r25
.reg EA2    r26
.reg EA3    r27
.reg EG     r28
.reg OA0    r29
.reg OA1    r30
.reg OA2    r31
.reg OA3    r32
.reg OG     r33
.reg EP0    r34
.reg EP1    r35
.reg EP2    r36
.reg EP3    r37
.reg OP0    r38
.reg OP1    r39
.reg OP2    r40
.reg OP3    r41

; Finished elements of the previous vertex
.reg Q0     r42
.reg Q1     r43
.reg Q2     r44
.reg Q3     r45
.reg Q4     r46
.reg Q5     r47
.reg Q6     r48
.reg Q7     r49
.reg Q8     r50
.reg Q9     r51
.reg Q10    r52
.reg Q11    r53
.reg Q12    r54
.reg Q13    r55
.reg QM     r56

; Elements touched by the cell of vertex k
.acc DG     acc0    ; k diag
.acc O1     acc1    ; k off1
.acc OH     acc2    ; k offh
.acc OH1    acc3    ; k offh1
.acc RH     acc4    ; k rhs
.acc D1     acc5    ; k+1 diag
.acc M1     acc6    ; k+1 offhm1
.acc H1     acc7    ; k+1 offh
.acc R1     acc8    ; k+1 rhs
.acc DH     acc9    ; k+h diag
.acc OHH    acc10   ; k+h off1
.acc RHH    acc11   ; k+h rhs
.acc DHH1   acc12   ; k+h+1 diag
.acc RHH1   acc13   ; k+h+1 rhs
.acc S0     acc14
.acc S1     acc15

; Read the configuration
        ldcf LT
        ldcf LPT
        ldcf LSAL
        ldcf LE1
        ldcf LEH
        ldcf LA
        ldcf NPTS
        ldcf NVERT
        ldcf ZERO
        ldcf ONE
        ldcf TWO
        ldcf SEED
        ldcf RING
        mul CNT, RING, ONE
        mul Q9, ZERO, ZERO
        mul Q10, ZERO, ZERO
        mul Q11, ZERO, ZERO

; Clear every vertex slot
CLEAR:  mac S0, CNT, ONE        | stmat ZERO, v0, diag
        macpn CNT, S0, ONE, ONE | stmat ZERO, v0, off1
        stmat ZERO, v0, offhm1
        stmat ZERO, v0, offh
        stmat ZERO, v0, offh1
        stmat ZERO, v0, rhs     | adv
        blt ZERO, CNT, CLEAR

; Invert the match count by Newton steps
        mul FOUR, TWO, TWO
        mul X, SEED, ONE
        mul CNT, RING, ONE
        beq NPTS, ZERO, NO_POINTS
NEWTON: mac S0, TWO, ONE
        macpn T, S0, NPTS, X
        mac S1, CNT, ONE
        macpn CNT, S1, FOUR, ONE
        mul X, X, T
        blt ZERO, CNT, NEWTON
        mul T, NVERT, X
        mul LD, LPT, T
        jmp WEIGHTS
NO_POINTS:
        mul LD, ZERO, ZERO

; Combine the constant weights
WEIGHTS:
        mac S0, LA, ONE
        macp CAT, S0, LT, ONE
        mac S1, LE1, ONE
        macp LE, S1, LEH, ONE

; First vertex: nothing finished yet
        ldin WS1
        ldin WSH
        ldin WE                 | mac DG, LSAL, WS1
        ldin GK                 | macn O1, LSAL, WS1
        mac D1, LSAL, WS1
        mac DG, LSAL, WSH
        macn OH, LSAL, WSH
        mac DH, LSAL, WSH
        mac DG, LE, WE
        macn O1, LE1, WE
        macn OH, LEH, WE
        mac D1, LE1, WE
        mac DH, LEH, WE
        mac DG, CAT, ONE
        mac RH, LT, GK          | btag 0, LOAD0
        btag 1, LOAD1
        btag 2, LOAD2
        jmp LOAD3

; Vertex header, with the previous vertex written back
VERTEX: ldin WS1                | btag 4, FINISH
        ldin WSH
        ldin WE                 | mac DG, LSAL, WS1
        ldin GK                 | macn O1, LSAL, WS1
        mac D1, LSAL, WS1       | stmat Q5, v0, diag
        mac DG, LSAL, WSH       | stmat Q6, v0, offhm1
        macn OH, LSAL, WSH      | stmat Q7, v0, offh
        mac DH, LSAL, WSH       | stmat Q8, v0, rhs
        mac DG, LE, WE          | stmat Q12, vh, diag
        macn O1, LE1, WE        | stmat Q13, vh, rhs
        macn OH, LEH, WE        | out Q0, diag
        mac D1, LE1, WE         | out Q1, off1
        mac DH, LEH, WE         | out QM, offhm1
        mac DG, CAT, ONE        | out Q2, offh
        mac RH, LT, GK          | out Q3, offh1
        out Q4, rhs             | btag 0, LOAD0
        btag 1, LOAD1
        btag 2, LOAD2

; Four records: slot 3 first
LOAD3:  ldin OA0
        ldin OA1
        ldin OA2                | mul OP0, LD, OA0
        ldin OA3                | mul OP1, LD, OA1
        ldin OG                 | mul OP2, LD, OA2
        mul OP3, LD, OA3

; Load slot 2, apply slot 3
CHAIN2: ldin EA0                | mac DG, OP0, OA0
        ldin EA1                | mac O1, OP0, OA1
        ldin EA2                | mul EP0, LD, EA0
        ldin EA3                | mul EP1, LD, EA1
        ldin EG                 | mul EP2, LD, EA2
        mul EP3, LD, EA3
        mac OH, OP0, OA2
        mac OH1, OP0, OA3
        mac RH, OP0, OG
        mac D1, OP1, OA1
        mac M1, OP1, OA2
        mac H1, OP1, OA3
        mac R1, OP1, OG
        mac DH, OP2, OA2
        mac OHH, OP2, OA3
        mac RHH, OP2, OG
        mac DHH1, OP3, OA3
        mac RHH1, OP3, OG

; Load slot 1, apply slot 2
CHAIN1: ldin OA0                | mac DG, EP0, EA0
        ldin OA1                | mac O1, EP0, EA1
        ldin OA2                | mul OP0, LD, OA0
        ldin OA3                | mul OP1, LD, OA1
        ldin OG                 | mul OP2, LD, OA2
        mul OP3, LD, OA3
        mac OH, EP0, EA2
        mac OH1, EP0, EA3
        mac RH, EP0, EG
        mac D1, EP1, EA1
        mac M1, EP1, EA2
        mac H1, EP1, EA3
        mac R1, EP1, EG
        mac DH, EP2, EA2
        mac OHH, EP2, EA3
        mac RHH, EP2, EG
        mac DHH1, EP3, EA3
        mac RHH1, EP3, EG

; Load slot 0, apply slot 1
CHAIN0: ldin EA0                | mac DG, OP0, OA0
        ldin EA1                | mac O1, OP0, OA1
        ldin EA2                | mul EP0, LD, EA0
        ldin EA3                | mul EP1, LD, EA1
        ldin EG                 | mul EP2, LD, EA2
        mul EP3, LD, EA3
        mac OH, OP0, OA2
        mac OH1, OP0, OA3
        mac RH, OP0, OG
        mac D1, OP1, OA1
        mac M1, OP1, OA2
        mac H1, OP1, OA3
        mac R1, OP1, OG
        mac DH, OP2, OA2
        mac OHH, OP2, OA3
        mac RHH, OP2, OG
        mac DHH1, OP3, OA3
        mac RHH1, OP3, OG

; Apply slot 0 and finish the cell. The partial sums are added in through
; ldacc before each element is packed.
APPLY0: macp Q6, M1, EP1, EA2   | stmat Q9, vhm1, diag
        macp Q7, H1, EP1, EA3   | stmat Q10, vhm1, off1
        macp Q12, DHH1, EP3, EA3 | stmat Q11, vhm1, rhs
        macp Q13, RHH1, EP3, EG | ldacc D1, v1, diag
        macp Q10, OHH, EP2, EA3 | ldacc R1, v1, rhs
        macp Q5, D1, EP1, EA1   | ldacc DG, v0, diag
        macp Q8, R1, EP1, EG    | ldacc O1, v0, off1
        macp Q3, OH1, EP0, EA3  | ldacc OH, v0, offh
        macp Q0, DG, EP0, EA0   | ldacc RH, v0, rhs
        macp Q1, O1, EP0, EA1   | ldacc DH, vh, diag
        macp Q2, OH, EP0, EA2   | ldacc RHH, vh, rhs
        macp Q4, RH, EP0, EG    | ldmat QM, v0, offhm1
        macp Q9, DH, EP2, EA2
        macp Q11, RHH, EP2, EG  | jmp VERTEX | adv

; Fewer records: load the first one into the matching slot
LOAD2:  ldin EA0
        ldin EA1
        ldin EA2                | mul EP0, LD, EA0
        ldin EA3                | mul EP1, LD, EA1
        ldin EG                 | mul EP2, LD, EA2
        mul EP3, LD, EA3        | jmp CHAIN1
LOAD1:  ldin OA0
        ldin OA1
        ldin OA2                | mul OP0, LD, OA0
        ldin OA3                | mul OP1, LD, OA1
        ldin OG                 | mul OP2, LD, OA2
        mul OP3, LD, OA3        | jmp CHAIN0
LOAD0:  ldin EA0
        ldin EA1
        ldin EA2                | mul EP0, LD, EA0
        ldin EA3                | mul EP1, LD, EA1
        ldin EG                 | mul EP2, LD, EA2
        mul EP3, LD, EA3        | jmp APPLY0

; Emit the last vertex and stop
FINISH: out Q0, diag
        out Q1, off1
        out QM, offhm1
        out Q2, offh
        out Q3, offh1
        out Q4, rhs
        halt
