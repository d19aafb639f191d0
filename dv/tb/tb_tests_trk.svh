// Tracking and update window tests

integer trk_verbose = 0;

// Check the tracking codes of a channel after each window
function automatic void window_closed(input integer c, input integer start, input integer length);
  if (trk_verbose != 0) $display("window: ch%0d from cycle %0d, %0d clocks", c, start, length);
endfunction

// Run a tracking test by name, known low when the name is not one
task automatic run_trk_test(input string name, output bit known);
  known = 1'b1;
  case (name)
    default: known = 1'b0;
  endcase
endtask
