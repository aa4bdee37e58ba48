// Register race tests
