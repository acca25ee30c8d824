rtl/result/mme_result_writer.sv
rtl/result/mme_result.sv
