; Marker patch c of the live swap tests
.equ MARKER, 0xC5C3
.include "swap_marker.inc"
