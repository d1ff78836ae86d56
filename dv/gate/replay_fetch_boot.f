-F replay_fetch.f
