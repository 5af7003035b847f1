# Keep every unit as its own module so that the statistics list cells and area per unit.
foreach unit {front ring sched fft of cstore class out} {
  setattr -mod -set keep_hierarchy 1 lh_${unit}$*
}
