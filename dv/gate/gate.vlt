`verilator_config

// every synthesized module keeps one copy of its code, however often it is placed
no_inline -module "gate_*"

// OpenSTA takes activity on the pins of leaf cells. The sequential cells are
// traced, and the platform's combinational cells are not, because their pins
// would take more memory than the build has. OpenSTA propagates activity
// from the flip-flops and unit ports through the combinational logic.
tracing_off -file "rtl/*"
tracing_off -file "dv/top/*"
tracing_off -file "dv/checkers/*"
tracing_off -file "dv/model/*"
tracing_off -file "dv/gate/dbf_gate_window.sv"
tracing_off -file "*/stdcell/asap7sc7p5t_*"
