; Leveling entry that issues a refresh with no window, before the job has
; written its first progress record. top_cmd_before_record also turns the
; refresh into an undefined word, and gives the jump the tag of another block.

.include "abi.inc"

.redirect job_wl -> p_job_wl

p_job_wl:
    li r12, JOB_WL
    li r13, JOB_WL
    lih r13, STAGE_WL | (STAGE_RG << 8)
    dcmd ref
    jmp job_stages
