mbt_timestamp.sv
mbt_record_builder.sv
mbt_record_fifo.sv
mbt_axis_tx.sv
mbt_output.sv
