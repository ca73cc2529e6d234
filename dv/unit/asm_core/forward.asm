; Matrix loads right behind stores, for the assembly core test

.reg A      r0
.reg B      r1
.reg C      r2
.reg Z      r3
.reg IN     r4
.reg D      r5
.reg E      r6
.reg F      r7
.reg G      r8
.reg H      r9
.acc S      acc0

; Read the words to store
        ldcf A
        ldcf B
        ldcf C
        ldcf Z
        ldin IN

; Load the word stored in the cycle before
        stmat A, v0, diag
        ldmat D, v0, diag

; Load another word behind a store, then the stored word
        stmat B, v1, off1
        ldmat E, v0, diag
        ldmat F, v1, off1

; Store one word twice, then load it
        stmat C, vh, rhs
        stmat IN, vh, rhs
        ldmat G, vh, rhs

; Add the word stored in the cycle before into an accumulator
        stmat B, vh1, offh
        ldacc S, vh1, offh

; Send the loaded words as one record
        out D, diag
        out E, off1
        out F, offhm1
        out G, offh
        macp H, S, Z, Z
        out H, offh1
        out A, rhs
        halt
