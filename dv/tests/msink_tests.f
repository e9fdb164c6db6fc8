// Test classes of the memory sink and replicator (tb_dts); one class per file.
