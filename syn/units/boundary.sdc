# arrival in ps of each boundary exception signal at the ports of its receivers, which is also the
# time that its driving unit, or the chain of units before it, may take. the driver sets an
# output delay of the cycle less this time and each receiver on the path an input delay of this
# time, so the two sides of a signal add up to one cycle. csr is the top-level input delay of
# syn/constraint.sdc
array set arrival {
  s0_write        1500
  s0_start         400
  s0_pred          800
  fetch_valid     1700
  fetch_start      600
  prefetch_pred   1000
  prefetch_take   1400
  final_end       1600
  launch_start     800
  csr             1000
  context         1350
  tag_stage       1950
  redirect         200
  redirect_index   100
  repair           800
  credit           200
  producer_valid  1500
}
