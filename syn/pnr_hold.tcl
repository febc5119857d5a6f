# The hold buffers of input-fed registers pass the repair's default cap of
# 20% new instances (see syn/config.mk), so every repair gets a cap of 100%.
if {[info commands knp_stock_repair_timing_helper] == ""} {
  rename repair_timing_helper knp_stock_repair_timing_helper
  proc repair_timing_helper {args} {
    knp_stock_repair_timing_helper {*}$args -max_buffer_percent 100
  }
}
