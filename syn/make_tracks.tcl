# =============================================================================
# make_tracks.tcl : routing tracks at the technology LEF's pitches
# =============================================================================
# The platform's track script swaps the pitches of Metal1 to Metal5: it lays
# the vertical Metal2 and Metal4 at 0.42 um and the horizontal layers at
# 0.48 um. The LEF gives 0.48 um for the vertical layers, the width of the
# cell site, and 0.42 um for the horizontal ones, a ninth of the row height,
# and the cells' Metal1 pins are drawn on that grid. On 0.42 um Metal2 tracks
# most pins have no on-track access, and the detailed router's first pass
# left about 53,000 Metal2 shorts and spacing violations in each build.
make_tracks Metal1    -x_offset 0.0  -x_pitch 0.48 -y_offset 0.0  -y_pitch 0.42
make_tracks Metal2    -x_offset 0.0  -x_pitch 0.48 -y_offset 0.0  -y_pitch 0.42
make_tracks Metal3    -x_offset 0.0  -x_pitch 0.48 -y_offset 0.0  -y_pitch 0.42
make_tracks Metal4    -x_offset 0.0  -x_pitch 0.48 -y_offset 0.0  -y_pitch 0.42
make_tracks Metal5    -x_offset 0.0  -x_pitch 0.48 -y_offset 0.0  -y_pitch 0.42
make_tracks TopMetal1 -x_offset 1.46 -x_pitch 2.28 -y_offset 1.46 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0  -x_pitch 4.0  -y_offset 2.0  -y_pitch 4.0
