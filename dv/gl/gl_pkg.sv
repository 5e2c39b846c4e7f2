// Gate-level testbench events

package gl_pkg;

  // Folder of the TCM images and expected contents
  string image_dir = "";

  // Raised by the testbench, seen by every RAM model
  int unsigned load_count = 0;
  int unsigned compare_count = 0;

  // Totals of the RAM models
  int unsigned images_loaded = 0;
  int unsigned words_compared = 0;
  int unsigned word_mismatches = 0;

endpackage
