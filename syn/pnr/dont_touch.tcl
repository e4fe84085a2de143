# Link driver protection

# Keep the link drivers of the crossbar out of buffer removal and repair. Each is sized for a
# link wire outside the block, which the timing of the block alone does not see, so the flow
# would otherwise remove or shrink them.
set link_drivers 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[string match *u_link_driver [$inst getName]]} {
    $inst setDoNotTouch 1
    incr link_drivers
  }
}
puts "dont_touch: $link_drivers link drivers marked"
