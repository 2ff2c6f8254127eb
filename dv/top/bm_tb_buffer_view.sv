// Reads the simulation arrays of the request tracker's read data, pad and write buffers
module bm_tb_buffer_view;

  // Rows of one buffer that are not all zero
  `define BM_TB_COUNT_NONZERO(ARRAY, COUNT) \
    foreach (ARRAY[row]) begin \
      if (ARRAY[row] !== '0) COUNT++; \
    end

  function automatic int unsigned nonzero_rows();
    int unsigned count = 0;
    `BM_TB_COUNT_NONZERO(u_read.u_rresp.u_data_buf.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_read.u_rresp.u_pad_buf.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_write_data.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_write_strb.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_old_line.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_old_pad.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_new_pad.g_flops.memory_q, count)
    `BM_TB_COUNT_NONZERO(u_write.u_service.u_wdata.u_cipher.g_flops.memory_q, count)
    return count;
  endfunction

  function automatic int unsigned total_rows();
    return $size(u_read.u_rresp.u_data_buf.g_flops.memory_q) +
        $size(u_read.u_rresp.u_pad_buf.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_write_data.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_write_strb.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_old_line.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_old_pad.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_new_pad.g_flops.memory_q) +
        $size(u_write.u_service.u_wdata.u_cipher.g_flops.memory_q);
  endfunction

  `undef BM_TB_COUNT_NONZERO

endmodule

bind bm_req_tracker bm_tb_buffer_view u_tb_buffer_view ();
