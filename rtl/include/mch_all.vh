// Machias-OFDM shared definitions in dependency order (include inside a module body)
`include "mch_defs.vh"
`include "mch_desc.vh"
`include "mch_report.vh"
`include "mch_regs.vh"
`include "mch_ctx.vh"
