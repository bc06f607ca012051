; Marker patch a of the live swap tests
.equ MARKER, 0xA5A1
.include "swap_marker.inc"
