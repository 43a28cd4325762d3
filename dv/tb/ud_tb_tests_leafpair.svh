  // Isolation of tenants inside their shares that keep two trees in one leaf sub-bank

  task test_share_leaf_pairs();
    env.log.error("share_leaf_pairs: not written yet");
  endtask
