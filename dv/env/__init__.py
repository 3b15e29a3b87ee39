"""Top-level testbench: Bench (drivers, sampler, scoreboard), pyuvm FwTest, stimulus words."""
