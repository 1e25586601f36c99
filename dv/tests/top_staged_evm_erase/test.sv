// ============================================================================
// test.sv : EVM erasure threshold written during the data slots
// ============================================================================

package amr_test_pkg;
  import amr_pkg::*;
  import amr_model_pkg::*;
  import amr_tb_pkg::*;

  localparam int N_DATA = 10;
  localparam int SUPERFRAMES = 4;

  // Loss threshold as after reset, and an erasure threshold far below the
  // pilot EVM of about 0.03 at 16 dB SNR
  localparam logic [15:0] EVM_LOSS = 16'h4000;
  localparam logic [15:0] EVM_ERASE_AFTER = 16'h0100;
  localparam logic [31:0] EQ_EVM_AFTER = {EVM_LOSS, EVM_ERASE_AFTER};

  // Superframe in whose data slots the new threshold is written
  localparam int WRITTEN_IN = 1;

  class amr_test;
    // QPSK and 16-QAM superframes in turn at 16 dB SNR. EQ_EVM is written
    // at the converter while data symbol 1 to 8 of superframe 1 arrives.
    // Superframe 1 must leave whole and unerased. From superframe 2 on,
    // every header and data symbol is erased, so both later headers fail
    // and their data are dropped.
    static task run(amr_tb_env env);
      amr_tb_scenario sc = new(env.seed);

      amr_tb_scenario_checks::staged_stream(sc, N_DATA, SUPERFRAMES);
      sc.rx_cfg.staged_evm_erase[WRITTEN_IN+1] = EVM_ERASE_AFTER / 65536.0;
      sc.build();

      // The model must keep superframe 1 and fail every later header, or
      // the run tests nothing
      foreach (sc.rx.result[i]) begin
        amr_model_sf_result res = sc.rx.result[i];
        int erased = 0;
        foreach (res.sym[j]) erased += res.sym[j].erased;
        if ((i > WRITTEN_IN) == res.header_ok || erased > 0)
          $fatal(
              1,
              "model superframe %0d: header passed %0d, %0d data symbols erased",
              i,
              res.header_ok,
              erased
          );
      end

      amr_tb_timing_log::keep_packets = 1;
      amr_tb_scenario_checks::start_without_holdover(env, sc);
      amr_tb_scenario_checks::play_with_staged_write(env, WRITTEN_IN, SCN_REG_EQ_EVM, EQ_EVM_AFTER,
                                                     $sformatf("EVM_ERASE 0x%04h", EVM_ERASE_AFTER
                                                     ));

      amr_tb_scenario_checks::expect_count(env, EVENT_HDR_OK, "HDR_OK", WRITTEN_IN + 1,
                                           WRITTEN_IN + 1);
      amr_tb_scenario_checks::expect_count(env, EVENT_HDR_FAIL, "HDR_FAIL",
                                           SUPERFRAMES - WRITTEN_IN - 1,
                                           SUPERFRAMES - WRITTEN_IN - 1);
      unerased_whole(env, WRITTEN_IN);
    endtask

    // Every data symbol of the superframe leaves once and unerased
    static function void unerased_whole(amr_tb_env env, int index);
      int first_seq = -1;
      int unerased = 0;
      foreach (amr_tb_timing_log::packets[i]) begin
        amr_tb_llr_packet p = amr_tb_timing_log::packets[i];
        if (first_seq < 0) first_seq = p.sf_seq;
        if (amr_tb_scenario_checks::sent_superframe(env, p, first_seq) != index) continue;
        if (p.sym_erased)
          env.sb.fail($sformatf("superframe %0d symbol %0d leaves erased", index, p.data_index));
        else unerased++;
      end
      $display("test: %0d data symbols of superframe %0d leave unerased", unerased, index);
      if (unerased != N_DATA)
        env.sb.fail(
            $sformatf(
            "%0d of the %0d data symbols of superframe %0d leave unerased", unerased, N_DATA, index
            ));
    endfunction
  endclass
endpackage
