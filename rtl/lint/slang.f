# slang warning waivers, each with its reason; none so far
