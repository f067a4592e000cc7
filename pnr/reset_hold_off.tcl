# Reset paths out of timing until placement
# The reset net has no buffers before placement, so its paths would steer repair
# to the wrong cells. Only data pins are timed until the exception is lifted.
set ::reset_starts [get_ports -quiet rst]
foreach pattern {u_reset_sync/* u_reset_sync.*} {
  set ::reset_starts [concat $::reset_starts [get_cells -quiet $pattern]]
}
if {[llength $::reset_starts] == 0} {
  error "no reset start point found"
}
set_false_path -from $::reset_starts
