// =============================================================================
// coverage_top.vlt
// Coverage exclusions of the top-level test builds
// =============================================================================

`verilator_config

// Lane hierarchy, sixteen copies here and covered by its own unit tests
coverage_off -file "rtl/coding/hd_bpc*"
coverage_off -file "rtl/coding/hd_mq*"
coverage_off -file "rtl/coding/hd_rdhull*"
coverage_off -file "rtl/coding/hd_lane*"
