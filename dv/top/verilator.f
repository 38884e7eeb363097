// Every delay of this testbench is above zero at run time, so Verilator
// leaves out the scheduling of #0, which slows every time step. A #0 at run
// time then stops the run with an error.
--no-sched-zero-delay
