; Leveling check with its own call to lane_found. top_block_end_tag gives the
; call the tag of another block.

.include "abi.inc"

.redirect wl_check -> p_check

p_check:
    movr r8, edge.lane_mask
    li r3, RES_WL
    call lane_found

p_found:
    jmp wl_found
