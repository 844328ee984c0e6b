-- message-level model of the two-level protocol, one line address, every cluster whole

const
  CLUSTER_COUNT: 2;
  CORE_COUNT: 1;
  FABRIC_SLOTS: 8;
  RSP_SLOTS: 2;
  SNP_SLOTS: 2;
  SRSP_SLOTS: 3;
  -- requester tags, forward and write-back sequence numbers count modulo TAG_MOD
  TAG_MOD: 2;
  -- the fabric may copy one message to the home or one forward
  REPLAY_BUDGET: 0;
  REPLAY_TO_HOME: true;
  REPLAY_FORWARDS: true;
  CHECK_PROGRESS: true;
  -- clusters from this index on lose their L1s
  CONCRETE_COUNT: 2;
  LEMMA_WB_EXCLUSIVE: true;
  -- one cache reset of one cluster, with its ClusterReset handshake
  RESET_BUDGET: 0;
