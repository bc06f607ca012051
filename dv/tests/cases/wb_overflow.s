; Leveling result block with 16 result writes. The testbench replaces the
; marked li with a status write, which the assembler would refuse as a
; seventeenth write-buffer entry in one block.

.include "abi.inc"

.equ STAT_SLOT, 0x1717

.redirect wl_results -> p_results

p_results:
    movr r1, edge.lane[0]
.rept SLOT, 0, 16
    rwr 0x30 + SLOT(r0), r1
.endr
    li r7, STAT_SLOT
    jmp wl_check
