rtl/tmg/ctg_tmg_pkg.sv
rtl/tmg/ctg_tmg_dither.sv
rtl/tmg/ctg_tmg_receiver.sv
rtl/tmg/ctg_tmg_plan.sv
rtl/tmg/ctg_tmg_sequencer.sv
rtl/tmg/ctg_tmg_report.sv
rtl/tmg/ctg_tmg.sv
