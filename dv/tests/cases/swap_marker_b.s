; Marker patch b of the live swap tests
.equ MARKER, 0xB5B2
.include "swap_marker.inc"
