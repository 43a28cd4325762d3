  // Isolation beside slot owners that send short bursts

  task test_share_burst_owners();
    env.log.error("share_burst_owners: not written yet");
  endtask
