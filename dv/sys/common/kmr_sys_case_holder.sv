// The case reader is a compilation-unit class, so the package cannot hold it.
class kmr_sys_case_holder;
  static kmr_case_reader reader;
endclass
