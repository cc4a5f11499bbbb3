// ard_test_scrub_init: the steps of ard_test_scrub that do not need the decoder's report of
// scrub lines: software device marking through DEV_MARK and DEV_MARK_STATUS, and the ECC
// initialization fill of the range, every line checked in the device model's storage with the
// C++ model's codec.
class ard_test_scrub_init extends ard_test_scrub;

  function new(ard_env env_h, string test_name, int unsigned test_seed);
    super.new(env_h, test_name, test_seed);
  endfunction

  virtual task body();
    test_dev_mark();
    set_range();
    test_ecc_init();
  endtask

endclass
