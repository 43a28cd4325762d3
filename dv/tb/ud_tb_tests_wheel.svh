  // Tenants inside their shares after forced row claims in some banks
  task test_claim_wheel_step();
    env.log.error("claim_wheel_step: not written yet");
  endtask
