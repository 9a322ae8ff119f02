// Lint waivers for the build lint, each with its reason (none so far)
