// Testbench checker binds

bind cz_epoch_ctrl cz_epoch_checker #(.TREES(TREES)) u_epoch_checker (
  .clk, .rst_n, .epoch, .commit_request, .commit_done, .queues_empty, .busy, .idle,
  .shadow_read, .shadow_write, .free_available, .free_pop, .log_push, .match_push,
  .match_push_full, .match_slot_write(match_write.slot_write), .overflow_write_valid,
  .overflow_word_write(overflow_write.word_write), .release_valid, .fatal, .init_done,
  .ecc_corrected(ecc_event.corrected), .ecc_uncorrectable(ecc_event.uncorrectable),
  .cleanup_free_push(cleanup_free_push), .log_count(log_count_q));
