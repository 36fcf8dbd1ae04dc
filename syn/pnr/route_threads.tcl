# The detailed router's memory grows with its threads, so it may run with fewer than the other steps
if {[info exists ::env(BGN_ROUTE_THREADS)] && $::env(BGN_ROUTE_THREADS) ne ""} {
  set_thread_count $::env(BGN_ROUTE_THREADS)
  puts "bgn detailed routing on $::env(BGN_ROUTE_THREADS) threads"
}
