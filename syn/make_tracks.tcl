# Routing tracks on the cell site grid (0.48 um by 3.78 um)

# Vertical tracks follow the sites and horizontal ones split a row into nine,
# which are also the pitches of the tech LEF, so the cell pins line up with
# the Metal2 tracks. The platform file puts vertical tracks on 0.42 um.
foreach layer {Metal1 Metal2 Metal3 Metal4 Metal5} {
  make_tracks $layer -x_offset 0.0 -x_pitch 0.48 -y_offset 0.0 -y_pitch 0.42
}

# power only, as in the platform file
make_tracks TopMetal1 -x_offset 1.46 -x_pitch 2.28 -y_offset 1.46 -y_pitch 2.28
make_tracks TopMetal2 -x_offset 2.0 -x_pitch 4.0 -y_offset 2.0 -y_pitch 4.0
