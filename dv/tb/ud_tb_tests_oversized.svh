  // Tenant inside its share beside seven oversized slot owners, one-beat messages
  task test_share_oversized_beat();
    env.log.error("share_oversized_beat: not written yet");
  endtask
