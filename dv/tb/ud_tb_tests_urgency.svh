  // Urgency of raised jobs and tokens

  task test_share_commit_raise();
    env.log.error("share_commit_raise: not written yet");
  endtask

  task test_share_token_close();
    env.log.error("share_token_close: not written yet");
  endtask
