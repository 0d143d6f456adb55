"""Transaction-level reference model of Silverfish-RSP."""
